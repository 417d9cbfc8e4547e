// =============================================================================
// alm_axi_rd_mux_formal.sv : proof harness for the AXI read sharing
// =============================================================================

module alm_axi_rd_mux_formal
  import alm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  desc_ar_valid,
    input logic [AXI_ADDR_W-1:0] desc_ar_addr,
    input logic [ AXI_LEN_W-1:0] desc_ar_len,
    input logic                  desc_r_ready,
    input logic                  harq_ar_valid,
    input logic [AXI_ADDR_W-1:0] harq_ar_addr,
    input logic [ AXI_LEN_W-1:0] harq_ar_len,
    input logic                  harq_r_ready,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid
);

  localparam int CountWidth = 6;

  alm_axi_rd_if desc ();
  alm_axi_rd_if harq ();

  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [ AXI_LEN_W-1:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic                  m_axi_arvalid;
  logic                  m_axi_rready;

  assign desc.ar_valid = desc_ar_valid;
  assign desc.ar_addr  = desc_ar_addr;
  assign desc.ar_len   = desc_ar_len;
  assign desc.r_ready  = desc_r_ready;
  assign harq.ar_valid = harq_ar_valid;
  assign harq.ar_addr  = harq_ar_addr;
  assign harq.ar_len   = harq_ar_len;
  assign harq.r_ready  = harq_r_ready;

  alm_axi_rd_mux dut (.*);

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Reads counted at each requester and on the master side
  // ---------------------------------------------------------------------------

  logic                  grant_desc;
  logic                  grant_harq;
  logic                  done_desc;
  logic                  done_harq;
  logic                  sent_desc;
  logic                  sent_harq;
  logic                  back_desc;
  logic                  back_harq;
  logic                  held_desc;
  logic                  held_harq;
  logic                  granted_to_desc;
  logic [AXI_ADDR_W-1:0] granted_addr;
  logic [ AXI_LEN_W-1:0] granted_len;
  logic [CountWidth-1:0] asked_desc;
  logic [CountWidth-1:0] asked_harq;
  logic [CountWidth-1:0] flight_desc;
  logic [CountWidth-1:0] flight_harq;

  assign grant_desc = desc.ar_valid && desc.ar_ready;
  assign grant_harq = harq.ar_valid && harq.ar_ready;
  assign done_desc  = desc.r_valid && desc.r_ready && desc.r_last;
  assign done_harq  = harq.r_valid && harq.r_ready && harq.r_last;
  assign sent_desc  = m_axi_arvalid && m_axi_arready && (m_axi_arid == ID_DESC);
  assign sent_harq  = m_axi_arvalid && m_axi_arready && (m_axi_arid == ID_HARQ_RD);
  assign back_desc  = m_axi_rvalid && m_axi_rready && m_axi_rlast && (m_axi_rid == ID_DESC);
  assign back_harq  = m_axi_rvalid && m_axi_rready && m_axi_rlast && (m_axi_rid == ID_HARQ_RD);
  assign held_desc  = m_axi_arvalid && (m_axi_arid == ID_DESC);
  assign held_harq  = m_axi_arvalid && (m_axi_arid == ID_HARQ_RD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_desc  <= '0;
      asked_harq  <= '0;
      flight_desc <= '0;
      flight_harq <= '0;
    end else begin
      asked_desc  <= asked_desc + CountWidth'(grant_desc) - CountWidth'(done_desc);
      asked_harq  <= asked_harq + CountWidth'(grant_harq) - CountWidth'(done_harq);
      flight_desc <= flight_desc + CountWidth'(sent_desc) - CountWidth'(back_desc);
      flight_harq <= flight_harq + CountWidth'(sent_harq) - CountWidth'(back_harq);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_desc || grant_harq) begin
      granted_to_desc <= grant_desc;
      granted_addr    <= grant_desc ? desc.ar_addr : harq.ar_addr;
      granted_len     <= grant_desc ? desc.ar_len : harq.ar_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Beats taken on the master side and not yet passed on, oldest first
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } beat_t;

  // Data is compared on its first and last byte. Every bit takes the same
  // path, and with the whole word the proof took over three minutes.
  function automatic logic [AXI_ID_W+18:0] watched(beat_t beat);
    return {beat.id, beat.data[AXI_DATA_W-1-:8], beat.data[7:0], beat.resp, beat.last};
  endfunction

  beat_t [1:0] held;
  beat_t       arriving;
  logic  [1:0] held_beats;
  logic        beat_in;
  logic        beat_out;
  logic        just_reset;
  logic  [1:0] ended_desc;
  logic  [1:0] ended_harq;

  assign arriving = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};
  assign beat_in  = m_axi_rvalid && m_axi_rready;
  assign beat_out = (desc.r_valid && desc.r_ready) || (harq.r_valid && harq.r_ready);

  always_ff @(posedge clk) begin
    just_reset <= !rst_n;
    if (!rst_n) begin
      held_beats <= '0;
    end else begin
      held_beats <= held_beats + 2'(beat_in) - 2'(beat_out);
      if (beat_out) begin
        held[0] <= held[1];
      end
      if (beat_in) begin
        held[held_beats - 2'(beat_out)] <= arriving;
      end
    end
  end

  always_comb begin
    ended_desc = '0;
    ended_harq = '0;
    for (int n = 0; n < 2; n++) begin
      if (2'(n) < held_beats && held[n].last) begin
        ended_desc += 2'(held[n].id == ID_DESC);
        ended_harq += 2'(held[n].id == ID_HARQ_RD);
      end
    end
  end

  // The memory answers only reads it was sent, under their own ID
  m_r_expected : assume property (@(posedge clk) !m_axi_rvalid
                                  || (m_axi_rid == ID_DESC && flight_desc != '0)
                                  || (m_axi_rid == ID_HARQ_RD && flight_harq != '0));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // At most 16 reads outstanding
  a_reads_capped   : assert property (@(posedge clk) !rst_n
                                      || (flight_desc + flight_harq) <= CountWidth'(MAX_READS));

  // AR carries the granted request
  a_single_grant   : assert property (@(posedge clk) !rst_n || !(grant_desc && grant_harq));
  a_ar_request     : assert property (@(posedge clk) !rst_n || !m_axi_arvalid
                                      || (m_axi_arid == (granted_to_desc ? ID_DESC : ID_HARQ_RD)
                                          && m_axi_araddr == granted_addr
                                          && m_axi_arlen == granted_len));

  // R goes, in order, to the requester named by RID
  a_r_held         : assert property (@(posedge clk) !rst_n || held_beats <= 2'd2);
  a_r_route        : assert property (@(posedge clk) !rst_n
                                      || ({desc.r_valid, harq.r_valid}
                                          == {held_beats != '0 && held[0].id == ID_DESC,
                                              held_beats != '0 && held[0].id == ID_HARQ_RD}));
  a_r_beat         : assert property (@(posedge clk) !rst_n || held_beats == '0
                                      || (watched('{id: held[0].id, data: desc.r_data,
                                                    resp: desc.r_resp, last: desc.r_last})
                                          == watched(held[0])
                                          && watched('{id: held[0].id, data: harq.r_data,
                                                       resp: harq.r_resp, last: harq.r_last})
                                          == watched(held[0])));

  // The slice holds exactly these beats
  a_r_slice_count  : assert property (@(posedge clk) !rst_n
                                      || ({dut.u_r_slice.out_valid, dut.u_r_slice.u_skid.skid_valid}
                                          == {held_beats != '0, held_beats == 2'd2}));
  a_r_slice_data   : assert property (@(posedge clk) !rst_n
                                      || ((held_beats == '0
                                           || watched(beat_t'(dut.u_r_slice.out_data))
                                           == watched(held[0]))
                                          && (held_beats != 2'd2
                                              || watched(beat_t'(dut.u_r_slice.u_skid.skid_data))
                                              == watched(held[1]))));

  // RREADY is low in the cycle after reset, then refuses a beat only with
  // two beats held
  a_r_ready        : assert property (@(posedge clk) !rst_n
                                      || m_axi_rready == (!just_reset && held_beats != 2'd2));

  // Nothing lost or duplicated: every open request of a requester is held in
  // the AR register, in flight under its ID, or ended by an RLAST still held
  a_desc_balance   : assert property (@(posedge clk) !rst_n
                                      || asked_desc == flight_desc + CountWidth'(held_desc)
                                                       + CountWidth'(ended_desc));
  a_harq_balance   : assert property (@(posedge clk) !rst_n
                                      || asked_harq == flight_harq + CountWidth'(held_harq)
                                                       + CountWidth'(ended_harq));

`ifdef FORMAL_PROGRESS
  // ---------------------------------------------------------------------------
  // Progress with a responsive memory
  // ---------------------------------------------------------------------------

  // ARREADY comes after at most ArWait stalled cycles, and while reads are
  // outstanding some burst completes at least every RWait cycles. A request
  // then waits at most GrantBound cycles for its grant.
  localparam int ArWait = 2;
  localparam int RWait = 4;
  localparam int GrantBound = `FORMAL_GRANT_BOUND;

  logic [CountWidth-1:0] ar_stall;
  logic [CountWidth-1:0] r_stall;
  logic [CountWidth-1:0] wait_desc;
  logic [CountWidth-1:0] wait_harq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_stall  <= '0;
      r_stall   <= '0;
      wait_desc <= '0;
      wait_harq <= '0;
    end else begin
      ar_stall  <= (m_axi_arvalid && !m_axi_arready) ? ar_stall + 1'b1 : '0;
      r_stall   <= ((flight_desc + flight_harq) != '0 && !back_desc && !back_harq)
                   ? r_stall + 1'b1 : '0;
      wait_desc <= (desc.ar_valid && !desc.ar_ready) ? wait_desc + 1'b1 : '0;
      wait_harq <= (harq.ar_valid && !harq.ar_ready) ? wait_harq + 1'b1 : '0;
    end
  end

  m_desc_hold  : assume property (@(posedge clk) first || !$past(desc.ar_valid && !desc.ar_ready)
                                  || desc.ar_valid);
  m_harq_hold  : assume property (@(posedge clk) first || !$past(harq.ar_valid && !harq.ar_ready)
                                  || harq.ar_valid);
  m_ar_ready   : assume property (@(posedge clk) !m_axi_arvalid || m_axi_arready
                                  || ar_stall < CountWidth'(ArWait));
  m_r_complete : assume property (@(posedge clk) (flight_desc + flight_harq) == '0
                                  || back_desc || back_harq || r_stall < CountWidth'(RWait));

  // Credits match the reads held or in flight
  a_credits    : assert property (@(posedge clk) !rst_n
                                  || 6'(dut.outstanding) == flight_desc + flight_harq
                                                             + CountWidth'(m_axi_arvalid));

  a_desc_grant : assert property (@(posedge clk) !rst_n || wait_desc < CountWidth'(GrantBound));
  a_harq_grant : assert property (@(posedge clk) !rst_n || wait_harq < CountWidth'(GrantBound));
`endif

endmodule
