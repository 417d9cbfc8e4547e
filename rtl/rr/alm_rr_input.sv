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
    // The row starts take q0 straight from the slot, and the tokens' last-CB
    // bits are read only by the bound checker.
    // verilator lint_off UNUSEDSIGNAL
    input  rr_slot_t                                  head_param,
    input  cb_token_t                                 rmw_token,
    input  cb_token_t                                 rmw_next_token,
    input  cb_token_t                                 rmw_fill_token,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      rmw_ready,
    input  logic                                      rmw_next_ready,
    input  logic                                      rmw_fill_pending,
    output logic                                      rmw_done,
    output logic                                      rmw_skip,
    output logic                                      start,
    output logic                                      setup,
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
    output logic      [   MAX_ROWS-1:0]               row_load,
    output logic                                      open,
    output logic                                      close,
    output logic                                      skip,
    output logic      [      BUF_W-1:0]               buffer,
    output walk_t                                     stream_walk,
    output logic      [   MAX_ROWS-1:0]               row_active,
    output logic                                      advance,
    output logic                                      two_symbols,
    output logic      [   MAX_ROWS-1:0][   LLR_W-1:0] llr_first,
    output logic      [   MAX_ROWS-1:0][   LLR_W-1:0] llr_second,
    input  logic      [   MAX_ROWS-1:0]               row_ok,
    output logic      [   MAX_ROWS-1:0]               pop,
    input  logic      [LANE_GROUPS-1:0][MAX_ROWS-1:0] grant,
    output logic      [      BUF_W-1:0]               drain_buffer,
    input  logic      [   MAX_ROWS-1:0]               row_busy,
    input  logic      [LANE_GROUPS-1:0]               bank_busy
);

  localparam int LLR_INDEX_W = $clog2(FE_LLRS);

  typedef enum logic [1:0] {
    LOOK_IDLE,
    LOOK_SETUP,
    LOOK_READY
  } look_t;

  typedef enum logic [1:0] {
    BACK_EMPTY,
    BACK_DRAIN,
    BACK_DONE
  } back_t;

  look_t                 look;
  back_t                 back;
  logic      [      1:0] ahead;
  cb_token_t             target;
  logic                  target_known;
  cb_token_t             filled;
  logic                  filled_ready;
  logic                  look_done;
  logic                  streaming;

  // Only the buffer index of the set-up CB is read, by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  cb_token_t             look_token;
  // verilator lint_on UNUSEDSIGNAL

  // The streaming CB's job and CB are read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  cb_token_t             stream_token;
  // verilator lint_on UNUSEDSIGNAL
  logic                  stream_skip;
  logic      [      3:0] stream_qm;
  logic                  back_skip;
  logic                  beat_valid;
  logic                  beat_ready;
  logic                  beat_fire;
  logic                  close_ok;
  logic                  input_ready;

  // The symbol index of a beat is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  cb_beat_t              beat;
  logic      [      1:0] input_count;
  logic                  unused_input_count;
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

  // A skipped CB drains its beats without touching the rows. Its last beat,
  // like every last beat, waits until the CB before it has left the banks.
  assign skip        = stream_skip || beat.skip;
  assign close_ok    = !beat.last || (back == BACK_EMPTY);
  assign beat_fire   = streaming && beat_valid && close_ok && (skip || (&row_ok));
  assign beat_ready  = beat_fire;
  assign close       = beat_fire && beat.last;
  assign advance     = beat_fire && !skip;

  // Each beat carries its own symbol count, because with three layers the
  // beats of one CB alternate two and one symbols.
  assign two_symbols = (beat.symbols == 2'd2);

  // ---------------------------------------------------------------------------
  // Lookahead of the next CB
  // ---------------------------------------------------------------------------

  // The next CB sits in the buffer after every CB still held here, which is
  // the closing one and the streaming one. With both held it is two buffers
  // on, and its set-up waits until the closing CB is done.
  assign ahead = 2'(back != BACK_EMPTY) + 2'(streaming);

  always_comb begin
    filled       = rmw_token;
    filled_ready = 1'b0;
    if (ahead == 2'd0) begin
      filled_ready = rmw_ready;
    end else if (ahead == 2'd1) begin
      filled       = rmw_next_token;
      filled_ready = rmw_next_ready;
    end
  end

  // The set-up only reads the slot, so it starts as soon as the fill of the
  // next CB has begun. This hides it behind the fill of a job's first CB.
  assign target       = filled_ready ? filled : rmw_fill_token;
  assign target_known = (ahead != 2'd2) && (filled_ready || rmw_fill_pending);

  assign head_slot = tag_slot(target.job);
  assign start     = (look == LOOK_IDLE) && target_known;
  assign setup     = (look == LOOK_SETUP);
  assign look_done = (look == LOOK_READY) || ((look == LOOK_SETUP) && setup_done);
  assign open      = look_done && filled_ready && (!streaming || close);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look <= LOOK_IDLE;
    end else begin
      unique case (look)
        LOOK_IDLE: begin
          if (target_known) begin
            look <= LOOK_SETUP;
          end
        end
        LOOK_SETUP: begin
          if (open) begin
            look <= LOOK_IDLE;
          end else if (setup_done) begin
            look <= LOOK_READY;
          end
        end
        LOOK_READY: begin
          if (open) begin
            look <= LOOK_IDLE;
          end
        end
        default: begin
          look <= LOOK_IDLE;
        end
      endcase
    end
  end

  // Configuration of the next CB
  always_ff @(posedge clk) begin
    if (start) begin
      look_token <= target;
      qm <= head_param.qm;
      ncb_free <= head_param.ncb_free;
      fill_start <= head_param.fill_start;
      filler <= head_param.f;
      zc <= head_param.zc;
      row_offset          <= (CB_CNT_W'(target.cb) < head_param.first_e1) ? head_param.row_off0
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

  // ---------------------------------------------------------------------------
  // Streaming CB
  // ---------------------------------------------------------------------------

  // The rows open the next CB in the cycle of the current CB's last beat, or
  // once its set-up and fill are done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming <= 1'b0;
    end else if (open) begin
      streaming <= 1'b1;
    end else if (close) begin
      streaming <= 1'b0;
    end
  end

  // The token is taken from the filled buffer, whose skip bit is final
  always_ff @(posedge clk) begin
    if (open) begin
      stream_token <= filled;
      stream_skip  <= filled.skip || slot_abort[tag_slot(filled.job)];
      stream_qm    <= qm;
      stream_walk  <= walk;
    end
  end

  assign buffer = stream_token.buffer;

  always_comb begin
    for (int k = 0; k < MAX_ROWS; k++) begin
      row_active[k] = (4'(k) < stream_qm);
    end
  end

  // ---------------------------------------------------------------------------
  // Closing CB
  // ---------------------------------------------------------------------------

  // The closed CB's final words and queued flushes drain into its own buffer
  // while the next CB streams. The buffer is handed on once none is left.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back <= BACK_EMPTY;
    end else begin
      unique case (back)
        BACK_EMPTY: begin
          if (close) begin
            back <= BACK_DRAIN;
          end
        end
        BACK_DRAIN: begin
          if (!(|row_busy) && !(|bank_busy)) begin
            back <= BACK_DONE;
          end
        end
        default: begin
          back <= BACK_EMPTY;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      drain_buffer <= stream_token.buffer;
      back_skip    <= skip;
    end
  end

  assign rmw_done = (back == BACK_DONE);
  assign rmw_skip = back_skip;

  // ---------------------------------------------------------------------------
  // Row loads and LLR selection
  // ---------------------------------------------------------------------------

  for (genvar k = 0; k < MAX_ROWS; k++) begin : g_row
    assign row_load[k]   = load_valid && (load_row == ROW_INDEX_W'(k));
    assign llr_first[k]  = beat.llr[k];
    assign llr_second[k] = beat.llr[LLR_INDEX_W'(stream_qm)+LLR_INDEX_W'(k)];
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
