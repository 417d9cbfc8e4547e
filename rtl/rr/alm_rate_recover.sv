// =============================================================================
// alm_rate_recover.sv : circular-buffer addressing and LLR combining
// =============================================================================

module alm_rate_recover
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          alm_slot_if.reader      slots,
          alm_slot_rd_if.reader   slot_rd,
          alm_stream_if.sink      cb_in,
          alm_cbb_rmw_if.combiner rmw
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

  state_t                                   state;
  logic                                     beat_valid;
  logic                                     beat_ready;
  logic                                     beat_fire;
  logic                                     two_symbols;
  logic     [     SLOT_W-1:0]               head_slot;
  logic     [            1:0]               input_count;
  logic                                     input_ready;

  // The symbol index of a beat and most job fields are read only by the
  // bound checker or by other units.
  // verilator lint_off UNUSEDSIGNAL
  cb_beat_t                                 beat;
  rr_slot_t                                 head_param;
  logic     [            1:0]               row_pushes         [MAX_ROWS];
  logic                                     unused_input_count;
  // verilator lint_on UNUSEDSIGNAL

  // per-CB configuration
  walk_t                                    walk;
  logic                                     skip;
  logic     [            3:0]               qm;
  logic     [      NCB_W-1:0]               ncb_free;
  logic     [      NCB_W-1:0]               fill_start;
  logic     [        K_W-1:0]               filler;
  logic     [       ZC_W-1:0]               zc;
  logic     [      NCB_W-1:0]               row_offset;

  // row starts
  logic                                     setup_done;
  logic                                     load_valid;
  logic     [ROW_INDEX_W-1:0]               load_row;
  pos_t                                     load_pos;

  // rows
  logic     [   MAX_ROWS-1:0]               row_active;
  logic     [   MAX_ROWS-1:0]               row_load;
  logic     [   MAX_ROWS-1:0]               row_ok;
  logic     [   MAX_ROWS-1:0]               final_ok;
  logic     [   MAX_ROWS-1:0]               row_empty;
  logic     [   MAX_ROWS-1:0]               head_valid;
  flush_t   [   MAX_ROWS-1:0]               head;
  logic     [   MAX_ROWS-1:0]               pop;
  logic                                     advance;
  logic                                     final_fire;

  // banks
  logic     [LANE_GROUPS-1:0][MAX_ROWS-1:0] grant;
  logic     [LANE_GROUPS-1:0]               bank_idle;

  // ---------------------------------------------------------------------------
  // Input beats
  // ---------------------------------------------------------------------------

  alm_fifo #(
      .WIDTH       ($bits(cb_beat_t)),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cb_in.valid),
      .in_ready (input_ready),
      .in_data  (cb_in.data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat),
      .count    (input_count)
  );

  assign unused_input_count = ^input_count;

  // No beat is taken while the unit is in reset
  assign cb_in.ready = input_ready && rst_n;

  assign head_slot = tag_slot(beat.job);
  assign slot_rd.slot = head_slot;
  assign head_param = slot_rd.fields;

  // A skipped CB drains its beats without touching the rows
  assign beat_fire = (state == ST_STREAM) && beat_valid && (skip || (&row_ok));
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
          if (beat_valid && rmw.ready) begin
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

  assign rmw.done = (state == ST_DONE);
  assign rmw.skip = skip;

  // Configuration of the CB at the head
  always_ff @(posedge clk) begin
    if (state == ST_IDLE) begin
      skip <= beat.skip || rmw.token.skip || slots.abort[head_slot];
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
  // Row start positions
  // ---------------------------------------------------------------------------

  alm_rr_row_start u_row_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .idle      (state == ST_IDLE),
      .setup     (state == ST_SETUP),
      .skip      (skip),
      .qm        (qm),
      .start_q   (head_param.q0),
      .row_offset(row_offset),
      .ncb_free  (ncb_free),
      .fill_start(fill_start),
      .filler    (filler),
      .zc        (zc),
      .done      (setup_done),
      .load_valid(load_valid),
      .load_row  (load_row),
      .load_pos  (load_pos)
  );

  // ---------------------------------------------------------------------------
  // Row address generators and write combining
  // ---------------------------------------------------------------------------

  assign advance = beat_fire && !skip;

  for (genvar k = 0; k < MAX_ROWS; k++) begin : g_row
    assign row_load[k] = load_valid && (load_row == ROW_INDEX_W'(k));

    alm_rr_row u_row (
        .clk        (clk),
        .rst_n      (rst_n),
        .setup      (state == ST_SETUP),
        .final_flush(state == ST_FINAL),
        .active     (row_active[k]),
        .advance    (advance),
        .final_fire (final_fire),
        .two_symbols(two_symbols),
        .walk       (walk),
        .load       (row_load[k]),
        .load_pos   (load_pos),
        .llr_first  (beat.llr[k]),
        .llr_second (beat.llr[LLR_INDEX_W'(qm)+LLR_INDEX_W'(k)]),
        .pop        (pop[k]),
        .ok         (row_ok[k]),
        .final_ok   (final_ok[k]),
        .empty      (row_empty[k]),
        .head_valid (head_valid[k]),
        .head       (head[k]),
        .pushed     (row_pushes[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Bank read-modify-write
  // ---------------------------------------------------------------------------

  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_bank
    alm_rr_bank #(
        .BANK(g)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .head_valid(head_valid),
        .head      (head),
        .grant     (grant[g]),
        .rd        (rmw.rd[g]),
        .wr        (rmw.wr[g]),
        .rd_addr   (rmw.rd_addr[g]),
        .wr_addr   (rmw.wr_addr[g]),
        .wdata     (rmw.wdata[g]),
        .rdata     (rmw.rdata[g]),
        .idle      (bank_idle[g])
    );
  end

  always_comb begin
    pop = '0;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      pop = pop | grant[g];
    end
  end

endmodule
