// =============================================================================
// alm_axi_rd_mux_sva.sv : AXI read sharing checks
// =============================================================================

module alm_axi_rd_mux_sva
  import alm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  desc_ar_valid,
    input logic                  desc_ar_ready,
    input logic [AXI_ADDR_W-1:0] desc_ar_addr,
    input logic [ AXI_LEN_W-1:0] desc_ar_len,
    input logic                  harq_ar_valid,
    input logic                  harq_ar_ready,
    input logic [AXI_ADDR_W-1:0] harq_ar_addr,
    input logic [ AXI_LEN_W-1:0] harq_ar_len,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  localparam int CountWidth = $clog2(MAX_READS + 1) + 1;

  // ---------------------------------------------------------------------------
  // Bursts in flight, counted independently of the design
  // ---------------------------------------------------------------------------

  logic [CountWidth-1:0] in_flight;
  logic [CountWidth-1:0] in_flight_desc;
  logic                  ar_sent;
  logic                  r_done;

  assign ar_sent = m_axi_arvalid && m_axi_arready;
  assign r_done  = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight      <= '0;
      in_flight_desc <= '0;
    end else begin
      in_flight <= in_flight + CountWidth'(ar_sent) - CountWidth'(r_done);
      in_flight_desc <= in_flight_desc + CountWidth'(ar_sent && (m_axi_arid == ID_DESC))
          - CountWidth'(r_done && (m_axi_rid == ID_DESC));
    end
  end

  a_reads_capped :
  assert property (in_flight <= CountWidth'(MAX_READS));

  a_response_expected :
  assert property (m_axi_rvalid |-> (in_flight != '0) || ar_sent);

  a_desc_response_expected :
  assert property (m_axi_rvalid && (m_axi_rid == ID_DESC) |-> (in_flight_desc != '0));

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------

  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  a_ar_known_id :
  assert property (m_axi_arvalid |-> (m_axi_arid == ID_DESC) || (m_axi_arid == ID_HARQ_RD));

  a_ar_burst_length :
  assert property (m_axi_arvalid |-> m_axi_arlen < AXI_LEN_W'(BURST_BEATS));

  a_ar_no_4k_crossing :
  assert property (m_axi_arvalid
                   |-> (13'(m_axi_araddr[11:0]) + ((13'(m_axi_arlen) + 13'd1) << 5)) <= 13'd4096);

  a_ar_aligned :
  assert property (m_axi_arvalid |-> m_axi_araddr[4:0] == '0);

  a_desc_request_stable :
  assert property (desc_ar_valid && !desc_ar_ready |=> desc_ar_valid && $stable(
      {desc_ar_addr, desc_ar_len}
  ));

  a_harq_request_stable :
  assert property (harq_ar_valid && !harq_ar_ready |=> harq_ar_valid && $stable(
      {harq_ar_addr, harq_ar_len}
  ));

  a_single_grant :
  assert property (!(desc_ar_ready && harq_ar_ready));

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  a_reset_quiet :
  assert property (disable iff (1'b0) reset_settled |-> !m_axi_rready);

  a_reset_clears :
  assert property (disable iff (1'b0) clock_low && !rst_n |=> !m_axi_arvalid);

  // ===========================================================================
  // Arbitration progress (cycle bound proven formally with a bounded memory)
  // ===========================================================================

  logic [1:0] passed_desc;
  logic [1:0] passed_harq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_desc <= '0;
      passed_harq <= '0;
    end else begin
      passed_desc <= (!desc_ar_valid || desc_ar_ready) ? '0 : passed_desc + 2'(harq_ar_ready);
      passed_harq <= (!harq_ar_valid || harq_ar_ready) ? '0 : passed_harq + 2'(desc_ar_ready);
    end
  end

  // A free slot with a credit left is never idle while a request waits
  a_progress_serve : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                      (desc_ar_valid || harq_ar_valid)
                                      && (!m_axi_arvalid || m_axi_arready)
                                      && (in_flight + CountWidth'(m_axi_arvalid)
                                          < CountWidth'(MAX_READS))
                                      |-> desc_ar_ready || harq_ar_ready);

  // A waiting request is passed over at most once
  a_progress_desc  : assert property (@(posedge clk) disable iff (!rst_n || !clock_low) passed_desc <= 2'd1);
  a_progress_harq  : assert property (@(posedge clk) disable iff (!rst_n || !clock_low) passed_harq <= 2'd1);

endmodule
