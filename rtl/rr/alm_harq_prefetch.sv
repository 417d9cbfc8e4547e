// =============================================================================
// alm_harq_prefetch.sv : CB buffer clear and soft-buffer prefetch
// =============================================================================

module alm_harq_prefetch
  import alm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
           alm_slot_if.reader      slots,
           alm_slot_rd_if.reader   slot_rd,
           alm_harq_if.manager     harq,
           alm_axi_rd_if.master    harq_rd,
           alm_cbb_fill_if.manager fill,
    output logic                   flag_valid,
    input  logic                   flag_ready,
    output job_tag_t               flag_job,
    output status_t                flag_flags
);

  localparam int LINES_W = 11;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BURST_BYTES = BURST_BEATS * BEAT_BYTES;

  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_CLASS,
    FILL_CB,
    FILL_CLEAR,
    FILL_READ,
    FILL_RECLEAR,
    FILL_DONE
  } fill_state_t;

  typedef struct packed {
    job_tag_t job;
    status_t  flags;
  } flag_event_t;

  function automatic logic [LINES_W-1:0] line_count(logic [COL_W-1:0] high_column,
                                                    logic [GROUP_W:0] groups);
    return LINES_W'(LINES_W'(high_column - 1'b1) * LINES_W'(groups));
  endfunction

  function automatic logic [AXI_LEN_W-1:0] burst_len(logic [LINES_W-1:0] beats_left);
    return (beats_left > LINES_W'(BURST_BEATS)) ? AXI_LEN_W'(BURST_BEATS - 1)
                                                : AXI_LEN_W'(beats_left - 1'b1);
  endfunction

  // RLAST and the flag queue's count are not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic                          r_last_unused;
  logic        [           1:0]  fill_flag_count;
  logic                          line_last;
  // verilator lint_on UNUSEDSIGNAL

  sb_fmt_t                       fill_fmt;
  logic        [SB_SHIFT_W-1:0]  fill_shift;
  logic        [   LINES_W-1:0]  fill_beats;
  logic                          unpack_ready;
  logic                          line_valid;
  logic                          fill_bypass;
  logic                          r_beat_valid;
  logic        [AXI_DATA_W-1:0]  r_beat_data;
  logic                          unpack_valid;
  logic [GROUP_LANES-1:0][LLR_W-1:0] unpack_line;
  logic [GROUP_LANES-1:0][LLR_W-1:0] line;
  logic                          r_fire_error;

  fill_state_t                   fill_state;
  job_tag_t                      fill_tag;
  job_tag_t                      fill_tag_next;
  logic                          fill_tag_step;
  logic        [    SLOT_W-1:0]  fill_slot;

  // Only a few job fields are read here
  // verilator lint_off UNUSEDSIGNAL
  prefetch_slot_t                fill_param;
  // verilator lint_on UNUSEDSIGNAL
  logic        [  CB_CNT_W-1:0]  fill_cb;
  logic        [  CB_CNT_W-1:0]  fill_count;
  logic                          fill_prefetch;
  logic                          fill_skip;
  logic        [     GROUP_W:0]  fill_groups;
  logic        [   LINES_W-1:0]  fill_lines;
  logic        [AXI_ADDR_W-1:0]  fill_base;
  logic        [          19:0]  fill_stride;
  logic        [   LINES_W-1:0]  ar_left;
  logic        [AXI_ADDR_W-1:0]  ar_addr;
  logic        [   LINES_W-1:0]  r_left;
  logic        [    WORD_W-1:0]  r_word;
  logic        [     GROUP_W:0]  r_group;
  logic                          r_error;
  logic                          r_fire;
  logic                          ar_fire;
  logic                          fill_job_empty;

  logic                          fill_flag_push;
  flag_event_t                   fill_flag_event;
  logic                          fill_flag_ready;
  flag_event_t                   fill_flag_head;

  assign fill_slot      = tag_slot(fill_tag);
  assign fill_param     = slot_rd.fields;
  assign fill_job_empty = fill_param.param_err || fill_param.no_record || (fill_param.c == '0);
  assign ar_fire        = harq_rd.ar_valid && harq_rd.ar_ready;
  assign r_fire         = harq_rd.r_valid && harq_rd.r_ready;

  // ===========================================================================
  // Fill sequence, one CB ahead of the combiner
  // ===========================================================================

  // The read port is registered in the table, so it is given the tag that
  // fill_tag takes at the next edge.
  assign fill_tag_step = ((fill_state == FILL_IDLE) && tag_live(fill_tag, slots.ready, slots.lap)
                          && fill_job_empty)
                         || ((fill_state == FILL_DONE) && (fill_cb == fill_count - 1'b1));
  assign fill_tag_next = fill_tag_step ? tag_next(fill_tag) : fill_tag;
  assign slot_rd.slot  = rst_n ? tag_slot(fill_tag_next) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_state <= FILL_IDLE;
      fill_tag   <= '0;
    end else begin
      fill_tag <= fill_tag_next;
      unique case (fill_state)
        FILL_IDLE: begin
          if (tag_live(fill_tag, slots.ready, slots.lap) && !fill_job_empty) begin
            fill_state <= FILL_CLASS;
          end
        end
        FILL_CLASS: begin
          if (harq.fill_ack) begin
            fill_state <= FILL_CB;
          end
        end
        FILL_CB: begin
          if (fill.free) begin
            fill_state <= FILL_CLEAR;
          end
        end
        FILL_CLEAR: begin
          fill_state <= (fill_prefetch && !fill_skip) ? FILL_READ : FILL_DONE;
        end
        FILL_READ: begin
          if (line_valid && r_left == LINES_W'(1)) begin
            fill_state <= (r_error || r_fire_error) ? FILL_RECLEAR : FILL_DONE;
          end
        end
        FILL_RECLEAR: begin
          if (fill_flag_ready) begin
            fill_state <= FILL_DONE;
          end
        end
        default: begin
          if (fill_cb == fill_count - 1'b1) begin
            fill_state <= FILL_IDLE;
          end else begin
            fill_state <= FILL_CB;
          end
        end
      endcase
    end
  end

  // Job and CB parameters
  always_ff @(posedge clk) begin
    if (fill_state == FILL_IDLE) begin
      fill_count  <= fill_param.c;
      fill_groups <= fill_param.groups;
      fill_lines  <= line_count(fill_param.hw_old, fill_param.groups);
      fill_base   <= fill_param.softbuf_addr;
      fill_stride <= fill_param.cb_stride;
      fill_fmt    <= fill_param.sb_fmt;
      fill_shift  <= fill_param.sb_shift;
      fill_cb     <= '0;
    end
    if (fill_state == FILL_CLASS) begin
      fill_beats <= sb_beat_count(fill_lines, fill_fmt);
    end
    if (fill_state == FILL_CLASS && harq.fill_ack) begin
      fill_prefetch <= !harq.fill_as_new && fill_param.harq_retx && fill_param.hw_old_valid
                       && (fill_param.hw_old >= COL_W'(FIRST_COL));
    end
    if (fill_state == FILL_CB) begin
      fill_skip <= slots.abort[fill_slot];
    end
    if (fill_state == FILL_DONE) begin
      fill_cb   <= fill_cb + 1'b1;
      fill_base <= fill_base + AXI_ADDR_W'(fill_stride);
    end
  end

  assign harq.fill_req = (fill_state == FILL_CLASS) && fill_flag_ready && rst_n;
  assign harq.fill_job = fill_tag;

  assign fill.clear    = (fill_state == FILL_CLEAR)
                      || ((fill_state == FILL_RECLEAR) && fill_flag_ready);
  assign fill.done     = (fill_state == FILL_DONE);
  assign fill.pending  = (fill_state != FILL_IDLE);

  always_comb begin
    fill.token         = '0;
    fill.token.job     = fill_tag;
    fill.token.cb      = CB_W'(fill_cb);
    fill.token.buffer  = fill.buffer;
    fill.token.skip    = fill_skip;
    fill.token.last_cb = (fill_cb == fill_count - 1'b1);
  end

  // ===========================================================================
  // Prefetch reads
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (fill_state == FILL_CLEAR) begin
      ar_left <= fill_beats;
      ar_addr <= fill_base;
    end else if (ar_fire) begin
      ar_left <= ar_left - (LINES_W'(harq_rd.ar_len) + 1'b1);
      ar_addr <= ar_addr + AXI_ADDR_W'(BURST_BYTES);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      harq_rd.ar_valid <= 1'b0;
    end else if (ar_fire) begin
      harq_rd.ar_valid <= 1'b0;
    end else if (fill_state == FILL_READ && ar_left != '0 && !harq_rd.ar_valid) begin
      harq_rd.ar_valid <= 1'b1;
    end
  end

  assign harq_rd.ar_addr = ar_addr;
  assign harq_rd.ar_len  = burst_len(ar_left);
  assign harq_rd.r_ready = (fill_state == FILL_READ) && (fill_bypass || unpack_ready) && rst_n;
  assign r_fire_error    = r_fire && resp_error(harq_rd.r_resp);

  // 8-bit beats are lines already. They are registered before they fan out to
  // the buffer banks, as the unpacker's lines are, and keep the 8-bit timing.
  assign fill_bypass = (fill_fmt == SB_FMT_8);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_beat_valid <= 1'b0;
    end else begin
      r_beat_valid <= r_fire && fill_bypass;
    end
  end

  always_ff @(posedge clk) begin
    r_beat_data <= harq_rd.r_data;
  end

  assign line_valid = fill_bypass ? r_beat_valid : unpack_valid;
  assign line       = fill_bypass ? r_beat_data : unpack_line;

  // Stored codes back to lines, bytes past the CB's last line dropped
  alm_sb_unpack u_unpack (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (fill_state == FILL_CLEAR && fill_prefetch && !fill_skip && !fill_bypass),
      .fmt       (fill_fmt),
      .shift     (fill_shift),
      .lines     (fill_lines),
      .beat_valid(r_fire && !fill_bypass),
      .beat_ready(unpack_ready),
      .beat_data (harq_rd.r_data),
      .line_valid(unpack_valid),
      .line      (unpack_line),
      .line_last (line_last)
  );

  // Lines in soft-buffer order, column by column
  always_ff @(posedge clk) begin
    if (fill_state == FILL_CLEAR) begin
      r_left  <= fill_lines;
      r_word  <= '0;
      r_group <= '0;
      r_error <= 1'b0;
    end else begin
      if (r_fire_error) begin
        r_error <= 1'b1;
      end
      if (line_valid) begin
        r_left <= r_left - 1'b1;
        if (r_group == fill_groups - 1'b1) begin
          r_group <= '0;
          r_word  <= r_word + 1'b1;
        end else begin
          r_group <= r_group + 1'b1;
        end
      end
    end
  end

  // Beat counts end each burst, so RLAST is left to the checker
  assign r_last_unused = harq_rd.r_last;

  // An errored CB still takes every beat and is cleared again after its last
  // line, so a late line of it never reaches the next CB's buffer

  assign fill.wr_valid = line_valid && !r_error;
  assign fill.wr_word  = r_word;
  assign fill.wr_group = GROUP_W'(r_group);
  assign fill.wr_llr   = line;

  // ===========================================================================
  // Class and prefetch flags
  // ===========================================================================

  always_comb begin
    fill_flag_push        = 1'b0;
    fill_flag_event.job   = fill_tag;
    fill_flag_event.flags = '0;
    if (fill_state == FILL_CLASS && harq.fill_ack) begin
      fill_flag_event.flags[FLAG_NEW_DATA]  = harq.fill_as_new || !fill_param.harq_retx;
      fill_flag_event.flags[FLAG_HARQ_LOST] = harq.fill_lost || fill_param.harq_lost;
      fill_flag_push                        = |fill_flag_event.flags;
    end
    if (fill_state == FILL_RECLEAR && fill_flag_ready) begin
      fill_flag_event.flags[FLAG_HARQ_RD] = 1'b1;
      fill_flag_push                      = 1'b1;
    end
  end

  alm_fifo #(
      .WIDTH       ($bits(flag_event_t)),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_fill_flags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_flag_push),
      .in_ready (fill_flag_ready),
      .in_data  (fill_flag_event),
      .out_valid(flag_valid),
      .out_ready(flag_ready),
      .out_data (fill_flag_head),
      .count    (fill_flag_count)
  );

  assign flag_job   = fill_flag_head.job;
  assign flag_flags = fill_flag_head.flags;

endmodule
