// =============================================================================
// alm_rr_input.sv : rate recovery input queue and CB sequencing
// =============================================================================

module alm_rr_input
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    output logic                                      in_ready,
    input  cb_beat_t                                  in_data,
    input  logic      [  JOB_SLOTS-1:0]               slot_abort,
    output logic      [     SLOT_W-1:0]               head_slot,
    // The row starts take q0 straight from the slot, and the token's job and
    // CB are read only by the bound checker.
    // verilator lint_off UNUSEDSIGNAL
    input  rr_slot_t                                  head_param,
    input  cb_token_t                                 rmw_token,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      rmw_ready,
    output logic                                      rmw_done,
    output logic                                      rmw_skip,
    output logic                                      idle,
    output logic                                      setup,
    output logic                                      final_flush,
    output logic                                      skip,
    output logic      [            3:0]               qm,
    output logic      [      NCB_W-1:0]               ncb_free,
    output logic      [      NCB_W-1:0]               fill_start,
    output logic      [        K_W-1:0]               filler,
    output logic      [       ZC_W-1:0]               zc,
    output logic      [      NCB_W-1:0]               row_offset,
    output walk_t                                     walk,
    input  logic                                      setup_done,
    input  logic                                      load_valid,
    input  logic      [ROW_INDEX_W-1:0]               load_row,
    output logic      [   MAX_ROWS-1:0]               row_active,
    output logic      [   MAX_ROWS-1:0]               row_load,
    output logic                                      advance,
    output logic                                      final_fire,
    output logic                                      two_symbols,
    output logic      [   MAX_ROWS-1:0][   LLR_W-1:0] llr_first,
    output logic      [   MAX_ROWS-1:0][   LLR_W-1:0] llr_second,
    input  logic      [   MAX_ROWS-1:0]               row_ok,
    input  logic      [   MAX_ROWS-1:0]               final_ok,
    input  logic      [   MAX_ROWS-1:0]               row_empty,
    output logic      [   MAX_ROWS-1:0]               pop,
    input  logic      [LANE_GROUPS-1:0][MAX_ROWS-1:0] grant,
    input  logic      [LANE_GROUPS-1:0]               bank_idle
);

  localparam int LLR_INDEX_W = $clog2(FE_LLRS);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_STREAM,
    ST_FINAL,
    ST_DRAIN,
    ST_DONE
  } state_t;

  state_t         state;
  logic           streaming;
  logic           beat_valid;
  logic           beat_ready;
  logic           beat_fire;
  logic           input_ready;

  // The symbol index of a beat is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  cb_beat_t       beat;
  logic     [1:0] input_count;
  logic           unused_input_count;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Input beats
  // ---------------------------------------------------------------------------

  alm_fifo #(
      .WIDTH       ($bits(cb_beat_t)),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (input_ready),
      .in_data  (in_data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat),
      .count    (input_count)
  );

  assign unused_input_count = ^input_count;

  // No beat is taken while the unit is in reset
  assign in_ready = input_ready && rst_n;

  assign head_slot = tag_slot(beat.job);

  // A skipped CB drains its beats without touching the rows
  assign streaming = (state == ST_STREAM);
  assign beat_fire = streaming && beat_valid && (skip || (&row_ok));
  assign beat_ready = beat_fire;
  assign final_fire = (state == ST_FINAL) && (&final_ok);

  // Each beat carries its own symbol count, because with three layers the
  // beats of one CB alternate two and one symbols.
  assign two_symbols = (beat.symbols == 2'd2);

  // ---------------------------------------------------------------------------
  // CB sequencing
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (beat_valid && rmw_ready) begin
            state <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (skip || setup_done) begin
            state <= ST_STREAM;
          end
        end
        ST_STREAM: begin
          if (beat_fire && beat.last) begin
            state <= skip ? ST_DONE : ST_FINAL;
          end
        end
        ST_FINAL: begin
          if (final_fire) begin
            state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if ((&row_empty) && (&bank_idle)) begin
            state <= ST_DONE;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  assign idle = (state == ST_IDLE);
  assign setup = (state == ST_SETUP);
  assign final_flush = (state == ST_FINAL);

  assign rmw_done = (state == ST_DONE);
  assign rmw_skip = skip;

  // Configuration of the CB at the head
  always_ff @(posedge clk) begin
    if (state == ST_IDLE) begin
      skip <= beat.skip || rmw_token.skip || slot_abort[head_slot];
      qm <= head_param.qm;
      ncb_free <= head_param.ncb_free;
      fill_start <= head_param.fill_start;
      filler <= head_param.f;
      zc <= head_param.zc;
      row_offset          <= (CB_CNT_W'(beat.cb) < head_param.first_e1) ? head_param.row_off0
                                                                         : head_param.row_off1;
      walk.ncb_last <= head_param.ncb_free - 1'b1;
      walk.fill_last <= head_param.fill_start - 1'b1;
      walk.fill_edge <= (head_param.fill_start != '0);
      walk.zc_last <= head_param.zc - 1'b1;
      walk.jump_word      <= head_param.bg2 ? WORD_W'(SYS_COLS_BG2 - FIRST_COL)
                                            : WORD_W'(SYS_COLS_BG1 - FIRST_COL);
      walk.wrap_word      <= (head_param.fill_start != '0) ? '0
                           : (head_param.bg2 ? WORD_W'(SYS_COLS_BG2 - FIRST_COL)
                                             : WORD_W'(SYS_COLS_BG1 - FIRST_COL));
    end
  end

  always_comb begin
    for (int k = 0; k < MAX_ROWS; k++) begin
      row_active[k] = (4'(k) < qm);
    end
  end

  // ---------------------------------------------------------------------------
  // Row loads and LLR selection
  // ---------------------------------------------------------------------------

  assign advance = beat_fire && !skip;

  for (genvar k = 0; k < MAX_ROWS; k++) begin : g_row
    assign row_load[k]   = load_valid && (load_row == ROW_INDEX_W'(k));
    assign llr_first[k]  = beat.llr[k];
    assign llr_second[k] = beat.llr[LLR_INDEX_W'(qm)+LLR_INDEX_W'(k)];
  end

  // ---------------------------------------------------------------------------
  // Row pops from the bank grants
  // ---------------------------------------------------------------------------

  always_comb begin
    pop = '0;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      pop = pop | grant[g];
    end
  end

endmodule
