// =============================================================================
// alm_axi_wr_mux_formal.sv : proof harness for the AXI write sharing
// =============================================================================

// Burst lengths a requester may ask for
`ifndef FORMAL_LENGTHS
`define FORMAL_LENGTHS 16
`endif

// One write requester as the mux sees it: every W burst follows its own
// granted AW, in order, with WLAST on beat AWLEN.
module alm_axi_wr_requester_formal
  import alm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 aw_valid,
    input logic                 aw_ready,
    input logic [AXI_LEN_W-1:0] aw_len,
    input logic                 w_valid,
    input logic                 w_ready,
    input logic                 w_last
);

  localparam int Depth = 4;

  logic [Depth-1:0][AXI_LEN_W-1:0] length;
  logic [        1:0]              head;
  logic [        1:0]              tail;
  logic [        2:0]              count;
  logic [AXI_LEN_W-1:0]            beat;
  logic                            granted;
  logic                            beat_taken;
  logic                            burst_done;

  assign granted    = aw_valid && aw_ready;
  assign beat_taken = w_valid && w_ready;
  assign burst_done = beat_taken && w_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
      beat  <= '0;
    end else begin
      if (granted) begin
        length[tail] <= aw_len;
        tail         <= tail + 1'b1;
      end
      if (burst_done) begin
        head <= head + 1'b1;
      end
      count <= count + 3'(granted) - 3'(burst_done);
      if (beat_taken) begin
        beat <= w_last ? '0 : beat + 1'b1;
      end
    end
  end

  // Requester behaviour
  m_len_legal    : assume property (@(posedge clk) !aw_valid || aw_len < AXI_LEN_W'(`FORMAL_LENGTHS));
  m_w_after_aw   : assume property (@(posedge clk) !w_valid || count != '0);
  m_w_last_place : assume property (@(posedge clk) !w_valid || w_last == (beat == length[head]));

  // The mux never grants past its own queue
  a_grants_held  : assert property (@(posedge clk) !rst_n || count <= 3'(Depth));

endmodule

module alm_axi_wr_mux_formal
  import alm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  harq_aw_valid,
    input logic [AXI_ADDR_W-1:0] harq_aw_addr,
    input logic [ AXI_LEN_W-1:0] harq_aw_len,
    input logic                  harq_w_valid,
    input logic [AXI_DATA_W-1:0] harq_w_data,
    input logic [AXI_STRB_W-1:0] harq_w_strb,
    input logic                  harq_w_last,
    input logic                  harq_b_ready,
    input logic                  out_aw_valid,
    input logic [AXI_ADDR_W-1:0] out_aw_addr,
    input logic [ AXI_LEN_W-1:0] out_aw_len,
    input logic                  out_w_valid,
    input logic [AXI_DATA_W-1:0] out_w_data,
    input logic [AXI_STRB_W-1:0] out_w_strb,
    input logic                  out_w_last,
    input logic                  out_b_ready,
    input logic                  uci_aw_valid,
    input logic [AXI_ADDR_W-1:0] uci_aw_addr,
    input logic [ AXI_LEN_W-1:0] uci_aw_len,
    input logic                  uci_w_valid,
    input logic [AXI_DATA_W-1:0] uci_w_data,
    input logic [AXI_STRB_W-1:0] uci_w_strb,
    input logic                  uci_w_last,
    input logic                  uci_b_ready,
    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid
);

  localparam int Depth = 4;

  alm_axi_wr_if harq ();
  alm_axi_wr_if out ();
  alm_axi_wr_if uci ();

  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [ AXI_LEN_W-1:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_bready;

  assign harq.aw_valid = harq_aw_valid;
  assign harq.aw_addr  = harq_aw_addr;
  assign harq.aw_len   = harq_aw_len;
  assign harq.w_valid  = harq_w_valid;
  assign harq.w_data   = harq_w_data;
  assign harq.w_strb   = harq_w_strb;
  assign harq.w_last   = harq_w_last;
  assign harq.b_ready  = harq_b_ready;
  assign out.aw_valid  = out_aw_valid;
  assign out.aw_addr   = out_aw_addr;
  assign out.aw_len    = out_aw_len;
  assign out.w_valid   = out_w_valid;
  assign out.w_data    = out_w_data;
  assign out.w_strb    = out_w_strb;
  assign out.w_last    = out_w_last;
  assign out.b_ready   = out_b_ready;
  assign uci.aw_valid  = uci_aw_valid;
  assign uci.aw_addr   = uci_aw_addr;
  assign uci.aw_len    = uci_aw_len;
  assign uci.w_valid   = uci_w_valid;
  assign uci.w_data    = uci_w_data;
  assign uci.w_strb    = uci_w_strb;
  assign uci.w_last    = uci_w_last;
  assign uci.b_ready   = uci_b_ready;

  alm_axi_wr_mux dut (.*);

`ifdef FORMAL_BEATS
  alm_axi_wr_requester_formal harq_model (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid(harq.aw_valid),
      .aw_ready(harq.aw_ready),
      .aw_len  (harq.aw_len),
      .w_valid (harq.w_valid),
      .w_ready (harq.w_ready),
      .w_last  (harq.w_last)
  );

  alm_axi_wr_requester_formal out_model (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid(out.aw_valid),
      .aw_ready(out.aw_ready),
      .aw_len  (out.aw_len),
      .w_valid (out.w_valid),
      .w_ready (out.w_ready),
      .w_last  (out.w_last)
  );

  alm_axi_wr_requester_formal uci_model (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid(uci.aw_valid),
      .aw_ready(uci.aw_ready),
      .aw_len  (uci.aw_len),
      .w_valid (uci.w_valid),
      .w_ready (uci.w_ready),
      .w_last  (uci.w_last)
  );
`endif

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Bursts in AW order on the master side
  // ---------------------------------------------------------------------------

  // Requesters numbered 0 HARQ, 1 output DMA, 2 UCI writer
  logic [                1:0]      grant_from;
  logic [ AXI_LEN_W-1:0]           grant_len;
  logic [Depth-1:0][1:0]           queue_from;
  logic [Depth-1:0][AXI_LEN_W-1:0] queue_len;
  logic [        1:0]              head;
  logic [        1:0]              tail;
  logic [        2:0]              pending;
  logic [ AXI_LEN_W-1:0]           beat;
  logic                            in_burst;
  logic [                1:0]      burst_from;
  logic                            aw_sent;
  logic                            w_beat;
  logic                            w_done;
  logic                            beat_out;
  logic                            beat_harq;
  logic                            beat_uci;
  logic [                1:0]      beat_from;
  logic [                1:0]      awid_from;

  assign aw_sent   = m_axi_awvalid && m_axi_awready;
  assign w_beat    = m_axi_wvalid && m_axi_wready;
  assign w_done    = w_beat && m_axi_wlast;
  assign beat_out  = out.w_valid && out.w_ready;
  assign beat_harq = harq.w_valid && harq.w_ready;
  assign beat_uci  = uci.w_valid && uci.w_ready;
  assign beat_from = beat_uci ? 2'd2 : (beat_out ? 2'd1 : 2'd0);
  assign awid_from = (m_axi_awid == ID_UCI) ? 2'd2 : ((m_axi_awid == ID_OUT) ? 2'd1 : 2'd0);

  function automatic logic [AXI_ID_W-1:0] id_of(logic [1:0] from);
    return (from == 2'd2) ? ID_UCI : ((from == 2'd1) ? ID_OUT : ID_HARQ_WR);
  endfunction

  always_ff @(posedge clk) begin
    if (harq.aw_valid && harq.aw_ready) begin
      grant_from <= 2'd0;
      grant_len  <= harq.aw_len;
    end
    if (out.aw_valid && out.aw_ready) begin
      grant_from <= 2'd1;
      grant_len  <= out.aw_len;
    end
    if (uci.aw_valid && uci.aw_ready) begin
      grant_from <= 2'd2;
      grant_len  <= uci.aw_len;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head     <= '0;
      tail     <= '0;
      pending  <= '0;
      beat     <= '0;
      in_burst <= 1'b0;
    end else begin
      if (aw_sent) begin
        queue_from[tail] <= awid_from;
        queue_len[tail]  <= m_axi_awlen;
        tail             <= tail + 1'b1;
      end
      if (w_done) begin
        head <= head + 1'b1;
      end
      pending <= pending + 3'(aw_sent) - 3'(w_done);
      if (w_beat) begin
        beat       <= m_axi_wlast ? '0 : beat + 1'b1;
        in_burst   <= !m_axi_wlast;
        burst_from <= beat_from;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses taken on the master side and not yet passed on, oldest first
  // ---------------------------------------------------------------------------

  logic [1:0][AXI_ID_W-1:0] held_id;
  logic [1:0][         1:0] held_resp;
  logic [1:0]               held_responses;
  logic                     response_in;
  logic                     response_out;
  logic                     just_reset;

  assign response_in  = m_axi_bvalid && m_axi_bready;
  assign response_out = (harq.b_valid && harq.b_ready) || (out.b_valid && out.b_ready)
                     || (uci.b_valid && uci.b_ready)
                     || (held_responses != '0 && held_id[0] != ID_HARQ_WR && held_id[0] != ID_OUT
                         && held_id[0] != ID_UCI);

  always_ff @(posedge clk) begin
    just_reset <= !rst_n;
    if (!rst_n) begin
      held_responses <= '0;
    end else begin
      held_responses <= held_responses + 2'(response_in) - 2'(response_out);
      if (response_out) begin
        held_id[0]   <= held_id[1];
        held_resp[0] <= held_resp[1];
      end
      if (response_in) begin
        held_id[held_responses-2'(response_out)]   <= m_axi_bid;
        held_resp[held_responses-2'(response_out)] <= m_axi_bresp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // AW carries the granted request
  a_aw_single_grant : assert property (@(posedge clk) !rst_n
                                       || (2'(harq.aw_ready) + 2'(out.aw_ready)
                                           + 2'(uci.aw_ready) <= 2'd1));
  a_aw_id_len       : assert property (@(posedge clk) !rst_n || !m_axi_awvalid
                                       || (m_axi_awid == id_of(grant_from)
                                           && m_axi_awlen == grant_len));
  a_aw_held         : assert property (@(posedge clk) !rst_n || pending <= 3'(Depth));

  // W beats come from exactly one requester and carry its data
  a_w_one_source    : assert property (@(posedge clk) !rst_n
                                       || (3'(w_beat) == 3'(beat_out) + 3'(beat_harq)
                                                         + 3'(beat_uci)));
  a_w_data          : assert property (@(posedge clk) !rst_n || !w_beat
                                       || ({m_axi_wdata, m_axi_wstrb, m_axi_wlast}
                                           == (beat_uci ? {uci.w_data, uci.w_strb, uci.w_last}
                                               : beat_out ? {out.w_data, out.w_strb, out.w_last}
                                                        : {harq.w_data, harq.w_strb, harq.w_last})));

  // W never interleaves bursts
  a_w_no_interleave : assert property (@(posedge clk) !rst_n || !(w_beat && in_burst
                                                                   && beat_from != burst_from));

  // W follows AW order
  a_w_after_aw      : assert property (@(posedge clk) !rst_n || !w_beat || pending != '0);
  a_w_order         : assert property (@(posedge clk) !rst_n || !w_beat
                                       || beat_from == queue_from[head]);

`ifdef FORMAL_BEATS
  // Every AW gets exactly its beats
  a_w_beats         : assert property (@(posedge clk) !rst_n || !w_beat
                                       || m_axi_wlast == (beat == queue_len[head]));
`endif

  // B goes, in order, to the requester named by BID, and a response of
  // another ID is dropped
  a_b_held          : assert property (@(posedge clk) !rst_n || held_responses <= 2'd2);
  a_b_valid         : assert property (@(posedge clk) !rst_n
                                       || ({harq.b_valid, out.b_valid, uci.b_valid}
                                           == {held_responses != '0 && held_id[0] == ID_HARQ_WR,
                                               held_responses != '0 && held_id[0] == ID_OUT,
                                               held_responses != '0 && held_id[0] == ID_UCI}));
  a_b_resp          : assert property (@(posedge clk) !rst_n || held_responses == '0
                                       || ({harq.b_resp, out.b_resp, uci.b_resp}
                                           == {held_resp[0], held_resp[0], held_resp[0]}));

  // BREADY is low in the cycle after reset, then refuses a response only
  // with two responses held
  a_b_ready         : assert property (@(posedge clk) !rst_n
                                       || m_axi_bready == (!just_reset && held_responses != 2'd2));

`ifdef FORMAL_PROGRESS
  // ---------------------------------------------------------------------------
  // Progress with a responsive memory and requesters
  // ---------------------------------------------------------------------------

  // AWREADY comes after at most ReadyWait stalled cycles, and while a burst's
  // AW has been accepted some W burst ends at least every BurstWait cycles. A
  // request then waits at most GrantBound cycles for its grant.
  localparam int ReadyWait = 2;
  localparam int BurstWait = 4;
  localparam int GrantBound = `FORMAL_GRANT_BOUND;
  localparam int WaitW = 6;

  logic [WaitW-1:0] aw_stall;
  logic [WaitW-1:0] w_stall;
  logic [WaitW-1:0] wait_harq;
  logic [WaitW-1:0] wait_out;
  logic [WaitW-1:0] wait_uci;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_stall  <= '0;
      w_stall   <= '0;
      wait_harq <= '0;
      wait_out  <= '0;
      wait_uci  <= '0;
    end else begin
      aw_stall  <= (m_axi_awvalid && !m_axi_awready) ? aw_stall + 1'b1 : '0;
      w_stall   <= (pending != '0 && !w_done) ? w_stall + 1'b1 : '0;
      wait_harq <= (harq.aw_valid && !harq.aw_ready) ? wait_harq + 1'b1 : '0;
      wait_out  <= (out.aw_valid && !out.aw_ready) ? wait_out + 1'b1 : '0;
      wait_uci  <= (uci.aw_valid && !uci.aw_ready) ? wait_uci + 1'b1 : '0;
    end
  end

  // A request may be withdrawn without a grant, and its fields hold while it stays
  m_harq_aw_hold : assume property (@(posedge clk) first || !$past(harq.aw_valid && !harq.aw_ready)
                                    || !harq.aw_valid
                                    || {harq.aw_addr, harq.aw_len} == $past({harq.aw_addr, harq.aw_len}));
  m_out_aw_hold  : assume property (@(posedge clk) first || !$past(out.aw_valid && !out.aw_ready)
                                    || !out.aw_valid
                                    || {out.aw_addr, out.aw_len} == $past({out.aw_addr, out.aw_len}));
  m_uci_aw_hold  : assume property (@(posedge clk) first || !$past(uci.aw_valid && !uci.aw_ready)
                                    || !uci.aw_valid
                                    || {uci.aw_addr, uci.aw_len} == $past({uci.aw_addr, uci.aw_len}));
  m_aw_ready     : assume property (@(posedge clk) !m_axi_awvalid || m_axi_awready
                                    || aw_stall < WaitW'(ReadyWait));
  m_w_burst      : assume property (@(posedge clk) pending == '0 || w_done
                                    || w_stall < WaitW'(BurstWait));

  // Queue state matches the bursts granted and not yet ended
  a_queue_count  : assert property (@(posedge clk) !rst_n
                                    || 3'(dut.queued) == pending + 3'(m_axi_awvalid));

  a_harq_grant   : assert property (@(posedge clk) !rst_n || wait_harq < WaitW'(GrantBound));
  a_out_grant    : assert property (@(posedge clk) !rst_n || wait_out < WaitW'(GrantBound));
  a_uci_grant    : assert property (@(posedge clk) !rst_n || wait_uci < WaitW'(GrantBound));
`endif

endmodule
