// =============================================================================
// alm_cb_split.sv : code-block boundaries and symbol indices
// =============================================================================

module alm_cb_split
  import alm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_if.reader       slots,
          alm_slot_rd_if.reader    slot_rd,
          alm_slot_view_if.monitor slot_view,
          alm_stream_if.sink       llr_in,
          alm_stream_if.source     cb_out
);

  localparam int OutDepth = 2;
  localparam int OutCountW = $clog2(OutDepth + 1);

  // ---------------------------------------------------------------------------
  // Input stage with the job parameters
  // ---------------------------------------------------------------------------

  llr_beat_t                 in_beat;
  logic      [   SLOT_W-1:0] in_slot;
  logic                      stage_valid;
  llr_beat_t                 stage_beat;
  logic      [ CB_CNT_W-1:0] stage_first_e1;
  logic      [      E_W-1:0] stage_e0;
  logic      [      E_W-1:0] stage_e1;
  logic                      advance;
  logic                      out_ready;
  logic      [OutCountW-1:0] out_count;

  assign in_beat      = llr_in.data;
  assign in_slot      = tag_slot(in_beat.job);
  assign slot_rd.slot = in_slot;
  assign advance      = !stage_valid || out_ready;
  assign llr_in.ready = advance && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (advance) begin
      stage_valid <= llr_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_beat     <= in_beat;
      stage_first_e1 <= slot_rd.fields.first_e1;
      stage_e0       <= slot_rd.fields.e0;
      stage_e1       <= slot_rd.fields.e1;
    end
  end

  // ---------------------------------------------------------------------------
  // CB counters
  // ---------------------------------------------------------------------------

  logic                    in_job;
  logic                    cb_open;
  logic     [CB_CNT_W-1:0] cb;
  logic     [     E_W-1:0] remain;
  logic     [     E_W-1:0] symbol;
  logic                    skip;
  logic                    push;
  logic                    cb_start;
  logic     [CB_CNT_W-1:0] cb_now;
  logic     [     E_W-1:0] remain_now;
  logic     [     E_W-1:0] symbol_now;
  logic                    skip_now;
  logic                    cb_end;
  cb_beat_t                beat;

  assign push       = stage_valid && out_ready;
  assign cb_start   = !in_job || !cb_open;
  assign cb_now     = in_job ? cb : '0;
  assign remain_now = !cb_start ? remain : (cb_now >= stage_first_e1) ? stage_e1 : stage_e0;
  assign symbol_now = cb_start ? '0 : symbol;
  assign skip_now   = cb_start ? slots.abort[tag_slot(stage_beat.job)] : skip;
  assign cb_end     = (remain_now == E_W'(stage_beat.count));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job  <= 1'b0;
      cb_open <= 1'b0;
      cb      <= '0;
    end else if (push) begin
      in_job  <= !stage_beat.last;
      cb_open <= !cb_end;
      cb      <= cb_end ? cb_now + 1'b1 : cb_now;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      remain <= remain_now - E_W'(stage_beat.count);
      symbol <= symbol_now + E_W'(stage_beat.symbols);
      skip   <= skip_now;
    end
  end

  // ---------------------------------------------------------------------------
  // CB beat
  // ---------------------------------------------------------------------------

  always_comb begin
    beat.job          = stage_beat.job;
    beat.cb           = CB_W'(cb_now);
    beat.symbols      = stage_beat.symbols;
    beat.symbol_index = symbol_now;
    beat.llr          = stage_beat.llr;
    beat.first        = cb_start;
    beat.last         = cb_end;
    beat.skip         = skip_now;
  end

  alm_fifo #(
      .WIDTH       ($bits(cb_beat_t)),
      .DEPTH       (OutDepth),
      .FALL_THROUGH(1'b0)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid),
      .in_ready (out_ready),
      .in_data  (beat),
      .out_valid(cb_out.valid),
      .out_ready(cb_out.ready),
      .out_data (cb_out.data),
      .count    (out_count)
  );

  // Occupancy is not needed, the handshake carries everything
  // verilator lint_off UNUSEDSIGNAL
  logic unused_out_count;
  assign unused_out_count = ^out_count;
  // verilator lint_on UNUSEDSIGNAL

endmodule
