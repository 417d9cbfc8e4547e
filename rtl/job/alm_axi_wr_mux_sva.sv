// =============================================================================
// alm_axi_wr_mux_sva.sv : AXI write sharing checks
// =============================================================================

module alm_axi_wr_mux_sva
  import alm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  harq_aw_valid,
    input logic                  harq_aw_ready,
    input logic [AXI_ADDR_W-1:0] harq_aw_addr,
    input logic [ AXI_LEN_W-1:0] harq_aw_len,
    input logic                  out_aw_valid,
    input logic                  out_aw_ready,
    input logic [AXI_ADDR_W-1:0] out_aw_addr,
    input logic [ AXI_LEN_W-1:0] out_aw_len,
    input logic                  uci_aw_valid,
    input logic                  uci_aw_ready,
    input logic [AXI_ADDR_W-1:0] uci_aw_addr,
    input logic [ AXI_LEN_W-1:0] uci_aw_len,
    input logic [           1:0] w_from,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // Cycles from an accepted AW, with W free for it, to its first WVALID
  localparam int WStartBound = 4;
  localparam int Depth = 8;
  localparam int PtrWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(Depth + 1) + 1;

  // ---------------------------------------------------------------------------
  // Burst lengths in AW order, kept apart from the design
  // ---------------------------------------------------------------------------

  logic [ AXI_LEN_W-1:0] expected_len[Depth];
  logic [  PtrWidth-1:0] head;
  logic [  PtrWidth-1:0] tail;
  logic [CountWidth-1:0] pending;
  logic [ AXI_LEN_W-1:0] beat;
  logic                  aw_sent;
  logic                  w_beat;
  logic                  w_done;
  logic                  in_burst;

  assign aw_sent = m_axi_awvalid && m_axi_awready;
  assign w_beat  = m_axi_wvalid && m_axi_wready;
  assign w_done  = w_beat && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head     <= '0;
      tail     <= '0;
      pending  <= '0;
      beat     <= '0;
      in_burst <= 1'b0;
    end else begin
      if (aw_sent) begin
        tail <= tail + 1'b1;
      end
      if (w_done) begin
        head <= head + 1'b1;
      end
      pending <= pending + CountWidth'(aw_sent) - CountWidth'(w_done);
      if (w_beat) begin
        beat     <= m_axi_wlast ? '0 : beat + 1'b1;
        in_burst <= !m_axi_wlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_sent) begin
      expected_len[tail] <= m_axi_awlen;
    end
  end

  a_queue_bound :
  assert property (pending <= CountWidth'(Depth));

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  a_w_after_aw :
  assert property (m_axi_wvalid |-> pending != '0);

  a_w_last_position :
  assert property (w_beat |-> m_axi_wlast == (beat == expected_len[head]));

  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_w_not_interleaved :
  assert property (w_beat && !m_axi_wlast |=> $stable(w_from));

  a_w_source_held :
  assert property (history_clean(1) && in_burst |-> $stable(w_from));

  a_w_continuous :
  assert property (w_beat && !m_axi_wlast |=> m_axi_wvalid);

  a_w_follows_aw :
  assert property ((pending != '0) && !in_burst |-> ##[0:WStartBound] m_axi_wvalid);

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------

  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  a_aw_known_id :
  assert property (m_axi_awvalid
                   |-> (m_axi_awid == ID_HARQ_WR) || (m_axi_awid == ID_OUT) || (m_axi_awid == ID_UCI));

  a_aw_burst_length :
  assert property (m_axi_awvalid |-> m_axi_awlen < AXI_LEN_W'(BURST_BEATS));

  a_aw_no_4k_crossing :
  assert property (m_axi_awvalid
                   |-> (13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 5)) <= 13'd4096);

  a_aw_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[4:0] == '0);

  // The write-back and the UCI writer may lower a request without a grant, to
  // pause or withdraw it on a stop, so only its fields are held while it stays
  a_harq_request_stable :
  assert property (harq_aw_valid && !harq_aw_ready ##1 harq_aw_valid |-> $stable(
      {harq_aw_addr, harq_aw_len}
  ));

  // The output DMA never withdraws a request
  a_out_request_stable :
  assert property (out_aw_valid && !out_aw_ready |=> out_aw_valid && $stable(
      {out_aw_addr, out_aw_len}
  ));

  a_uci_request_stable :
  assert property (uci_aw_valid && !uci_aw_ready ##1 uci_aw_valid |-> $stable(
      {uci_aw_addr, uci_aw_len}
  ));

  a_single_grant :
  assert property ($onehot0({harq_aw_ready, out_aw_ready, uci_aw_ready}));

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  a_b_known_id :
  assert property (m_axi_bvalid
                   |-> (m_axi_bid == ID_HARQ_WR) || (m_axi_bid == ID_OUT) || (m_axi_bid == ID_UCI));

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  a_reset_quiet :
  assert property (disable iff (1'b0) reset_settled |-> !m_axi_bready);

  a_reset_clears :
  assert property (disable iff (1'b0) clock_low && !rst_n |=> !m_axi_awvalid && !m_axi_wvalid);

  // ===========================================================================
  // Arbitration progress (cycle bound proven formally with a bounded memory)
  // ===========================================================================

  // Bursts the mux holds between AW grant and WLAST
  localparam int MuxQueue = 4;

  logic [1:0] passed_harq;
  logic [1:0] passed_out;
  logic [1:0] passed_uci;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_harq <= '0;
      passed_out  <= '0;
      passed_uci  <= '0;
    end else begin
      passed_harq <= (!harq_aw_valid || harq_aw_ready) ? '0
                     : passed_harq + 2'(out_aw_ready) + 2'(uci_aw_ready);
      passed_out  <= (!out_aw_valid || out_aw_ready) ? '0
                     : passed_out + 2'(harq_aw_ready) + 2'(uci_aw_ready);
      passed_uci  <= (!uci_aw_valid || uci_aw_ready) ? '0
                     : passed_uci + 2'(harq_aw_ready) + 2'(out_aw_ready);
    end
  end

  // A free slot with queue room is never idle while a request waits
  a_progress_serve :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                      (harq_aw_valid || out_aw_valid || uci_aw_valid)
                                      && (!m_axi_awvalid || m_axi_awready)
                                      && (pending + CountWidth'(m_axi_awvalid)
                                          < CountWidth'(MuxQueue))
                                      |-> harq_aw_ready || out_aw_ready || uci_aw_ready);

  // A waiting request is passed over at most once by each other requester
  a_progress_harq :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low) passed_harq <= 2'd2);
  a_progress_out :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low) passed_out <= 2'd2);
  a_progress_uci :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low) passed_uci <= 2'd2);

endmodule
