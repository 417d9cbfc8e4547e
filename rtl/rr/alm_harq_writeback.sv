// =============================================================================
// alm_harq_writeback.sv : soft-buffer write-back of drained CB buffers
// =============================================================================

module alm_harq_writeback
  import alm_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
           alm_slot_if.reader       slots,
           alm_slot_rd_if.reader    slot_rd,
           alm_harq_if.manager      harq,
           alm_axi_wr_if.master     harq_wr,
           alm_cbb_drain_if.manager drain,
    output logic                    flag_valid,
    input  logic                    flag_ready,
    output job_tag_t                flag_job,
    output status_t                 flag_flags
);

  localparam int LINES_W = 11;
  localparam int BYTES_W = 16;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BURST_BYTES = BURST_BEATS * BEAT_BYTES;
  localparam int BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int ROOM_W = $clog2(BURST_BYTES) + 2;
  localparam int DATA_DEPTH = 2 * BURST_BEATS;
  localparam int COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int WB_SEQ_W = 6;
  localparam int B_DEPTH = 16;
  localparam int READ_DELAY = 2;
  localparam int RAM_ADDR_W = $clog2(DATA_DEPTH);
  localparam int HEAD_DEPTH = 4;

  typedef enum logic [2:0] {
    WB_IDLE,
    WB_SETUP,
    WB_READ,
    WB_WAIT,
    WB_DONE
  } wb_state_t;

  typedef enum logic [1:0] {
    AW_IDLE,
    AW_ADDR,
    AW_DATA,
    AW_DROP
  } aw_state_t;

  typedef struct packed {
    job_tag_t job;
    status_t  flags;
  } flag_event_t;
  // a write burst, or the end of a job's write-back
  typedef struct packed {
    logic                     marker;
    logic                     failed;
    job_tag_t                 job;
    logic [WB_SEQ_W-1:0]      seq;
    logic [AXI_ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0]     len;
    logic [BEAT_OFFSET_W-1:0] tail;
  } burst_t;

  typedef struct packed {
    logic                marker;
    logic                failed;
    job_tag_t            job;
    logic [WB_SEQ_W-1:0] seq;
  } response_t;

  function automatic logic [LINES_W-1:0] line_count(logic [COL_W-1:0] high_column,
                                                    logic [GROUP_W:0] groups);
    return LINES_W'(LINES_W'(high_column - 1'b1) * LINES_W'(groups));
  endfunction

  // Beats of the burst that starts with bytes_left of the CB still to write
  function automatic logic [AXI_LEN_W-1:0] burst_len(logic [BYTES_W-1:0] bytes_left);
    logic [BYTES_W-1:0] last_byte;
    last_byte = bytes_left - 1'b1;
    return (bytes_left > BYTES_W'(BURST_BYTES)) ? AXI_LEN_W'(BURST_BEATS - 1)
                                                : AXI_LEN_W'(last_byte >> BEAT_OFFSET_W);
  endfunction

  function automatic logic [5:0] line_bytes(sb_fmt_t fmt);
    unique case (fmt)
      SB_FMT_6: return 6'd24;
      SB_FMT_4: return 6'd16;
      default:  return 6'd32;
    endcase
  endfunction

  // Bytes of one column's lines, by shifts
  function automatic logic [GROUP_W+6:0] group_bytes(logic [GROUP_W:0] groups, sb_fmt_t fmt);
    logic [GROUP_W+6:0] sixteen;
    sixteen = (GROUP_W + 7)'(groups) << 4;
    unique case (fmt)
      SB_FMT_6: return sixteen + (sixteen >> 1);
      SB_FMT_4: return sixteen;
      default:  return sixteen << 1;
    endcase
  endfunction

  // Room flags that only the bound checker reads, and unused counts
  // verilator lint_off UNUSEDSIGNAL
  logic                                wb_push_ready;
  logic                                data_ready;
  logic                                head_ready;
  logic        [                  1:0] wr_flag_count;
  logic        [                  2:0] wb_token_count;
  logic        [                  2:0] burst_count;
  logic        [$clog2(B_DEPTH+1)-1:0] resp_count;
  logic                                pack_last;
  // verilator lint_on UNUSEDSIGNAL

  // Only a few job fields are read here
  // verilator lint_off UNUSEDSIGNAL
  writeback_slot_t                     wb_param;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Line reads from the draining buffer
  // ===========================================================================

  logic      wb_token_valid;
  logic      wb_token_pop;
  cb_token_t wb_token;

  alm_fifo #(
      .WIDTH       ($bits(cb_token_t)),
      .DEPTH       (CB_BUFS + 1),
      .FALL_THROUGH(1'b0)
  ) u_wb_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain.enter),
      .in_ready (wb_push_ready),
      .in_data  (drain.token),
      .out_valid(wb_token_valid),
      .out_ready(wb_token_pop),
      .out_data (wb_token),
      .count    (wb_token_count)
  );

  wb_state_t                                wb_state;
  logic        [       LINES_W-1:0]         wb_left;
  logic                                     wb_first;
  logic        [         COL_W-1:0]         wb_high;
  logic        [    AXI_ADDR_W-1:0]         wb_softbuf;
  logic        [              19:0]         wb_stride;
  logic        [         GROUP_W:0]         wb_groups;
  logic        [       GROUP_W+6:0]         wb_group_bytes;
  logic        [          ZC_W-1:0]         wb_zc;
  sb_fmt_t                                  wb_fmt;
  logic        [    SB_SHIFT_W-1:0]         wb_shift;
  logic        [               5:0]         wb_line_bytes;
  logic        [    AXI_ADDR_W-1:0]         wb_base;
  logic        [    AXI_ADDR_W-1:0]         wb_addr;
  logic        [        WORD_W-1:0]         wb_word;
  logic        [         GROUP_W:0]         wb_group;
  logic        [       BYTES_W-1:0]         wb_bytes_left;
  logic signed [        ROOM_W-1:0]         wb_room;
  logic        [ BEAT_OFFSET_W-1:0]         wb_offset;
  logic                                     wb_partial;
  logic        [       BYTES_W-1:0]         cb_bytes;
  logic        [      WB_SEQ_W-1:0]         wb_seq;
  logic                                     wb_job_failed;
  logic        [               1:0]         wb_pending;
  logic                                     wb_read_fire;
  logic                                     wb_burst_start;
  logic                                     wb_burst_need;
  logic                                     wb_read_end;
  logic                                     wb_stop;
  logic                                     wb_skip;
  logic                                     wb_pack_idle;
  logic        [               1:0]         wb_line_beats;
  logic        [   BEAT_OFFSET_W:0]         wb_offset_next;
  logic        [         COUNT_W:0]         wb_coming;

  logic                                     burst_push;
  logic                                     burst_push_ready;
  burst_t                                   burst_in;
  logic                                     burst_valid;
  logic                                     burst_pop;
  burst_t                                   burst;

  logic                                     data_valid;
  logic                                     data_pop;
  logic        [    AXI_DATA_W-1:0]         data_out;
  logic        [       COUNT_W-1:0]         data_count;

  logic        [   GROUP_LANES-1:0]         lane_mask;
  logic        [   GROUP_LANES-1:0]         lane_mask_pipe [READ_DELAY];
  logic        [    READ_DELAY-1:0]         last_pipe;
  logic        [GROUP_LANES-1:0][LLR_W-1:0] masked_line;
  logic                                     pack_valid;
  logic                                     wb_bypass;
  logic                                     data_push;
  logic        [    AXI_DATA_W-1:0]         data_in;
  logic        [    AXI_DATA_W-1:0]         pack_data;

  logic                                     kill_armed;
  logic        [      WB_SEQ_W-1:0]         kill_seq;

  assign slot_rd.slot = tag_slot(wb_token.job);
  assign wb_param = slot_rd.fields;

  // The write-back samples the abort mark again at its own CB boundary
  assign wb_skip = wb_token.skip || slots.abort[tag_slot(wb_token.job)];

  // A CB's first line waits until every beat of the last CB is in the data buffer
  assign wb_pack_idle = (wb_coming == '0) && (wb_pending == '0);

  assign wb_read_fire = drain.rd_valid && drain.rd_ready;
  assign wb_stop = kill_armed && (kill_seq == wb_seq);

  // A burst is started once the lines read cover the started ones. When the
  // CB's last line runs into a burst not yet started, that burst carries the
  // packer's flush beat and is pushed even after an error, to be dropped at
  // AW, so the beat never reaches the next CB's bursts.
  assign wb_burst_need  = (wb_room <= 0) && (wb_bytes_left != '0)
                       && (!wb_stop || (wb_left == '0 && wb_room < 0));
  assign wb_burst_start = (wb_state == WB_READ) && wb_burst_need && burst_push_ready;
  assign wb_read_end    = ((wb_left == '0) || (wb_read_fire && wb_left == LINES_W'(1)))
                       && ((wb_bytes_left == '0)
                           || (wb_burst_start && wb_bytes_left <= BYTES_W'(BURST_BYTES)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_state <= WB_IDLE;
      wb_seq   <= '0;
    end else begin
      unique case (wb_state)
        WB_IDLE: begin
          if (wb_token_valid && (wb_skip || wb_pack_idle)) begin
            wb_state <= wb_skip ? WB_DONE : WB_SETUP;
            if (!wb_skip) begin
              wb_seq <= wb_seq + 1'b1;
            end
          end
        end
        WB_SETUP: begin
          wb_state <= WB_READ;
        end
        WB_READ: begin
          if (wb_read_end || (wb_room <= 0 && wb_stop && !wb_burst_need)) begin
            wb_state <= WB_WAIT;
          end
        end
        WB_WAIT: begin
          if (wb_pending == '0) begin
            wb_state <= WB_DONE;
          end
        end
        default: begin
          if (!wb_token.last_cb || burst_push_ready) begin
            wb_state <= WB_IDLE;
          end
        end
      endcase
    end
  end

  assign wb_token_pop    = (wb_state == WB_DONE) && (!wb_token.last_cb || burst_push_ready);
  assign drain.wb_done   = wb_token_pop;
  assign drain.wb_buffer = wb_token.buffer;

  // CB base address and per-job skip record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_job_failed <= 1'b0;
    end else if (wb_state == WB_IDLE && wb_token_valid && wb_skip) begin
      wb_job_failed <= 1'b1;
    end else if (wb_token_pop && wb_token.last_cb) begin
      wb_job_failed <= 1'b0;
    end
  end

  // Job fields are sampled first and the CB's address and length follow
  always_ff @(posedge clk) begin
    if (wb_state == WB_IDLE) begin
      wb_first       <= (wb_token.cb == '0);
      wb_high        <= wb_param.hw_new;
      wb_softbuf     <= wb_param.softbuf_addr;
      wb_stride      <= wb_param.cb_stride;
      wb_groups      <= wb_param.groups;
      wb_group_bytes <= group_bytes(wb_param.groups, wb_param.sb_fmt);
      wb_zc          <= wb_param.zc;
      wb_fmt         <= wb_param.sb_fmt;
      wb_shift       <= wb_param.sb_shift;
      wb_line_bytes  <= line_bytes(wb_param.sb_fmt);
    end
  end

  assign cb_bytes = BYTES_W'(BYTES_W'(wb_high - 1'b1) * BYTES_W'(wb_group_bytes));

  // Bytes are counted from the CB base. wb_room is the part of the started
  // bursts that lies at or past the next line's first byte, and a line is read
  // only while it is positive, so a 6-bit line that straddles two bursts is
  // read with the first of them.
  always_ff @(posedge clk) begin
    if (wb_state == WB_SETUP) begin
      wb_base       <= wb_first ? wb_softbuf : wb_base + AXI_ADDR_W'(wb_stride);
      wb_addr       <= wb_first ? wb_softbuf : wb_base + AXI_ADDR_W'(wb_stride);
      wb_left       <= line_count(wb_high, wb_groups);
      wb_bytes_left <= cb_bytes;
      wb_partial    <= (cb_bytes[BEAT_OFFSET_W-1:0] != '0);
      wb_room       <= '0;
      wb_offset     <= '0;
      wb_word       <= '0;
      wb_group      <= '0;
    end else begin
      if (wb_burst_start) begin
        wb_addr       <= wb_addr + AXI_ADDR_W'(BURST_BYTES);
        wb_bytes_left <= (wb_bytes_left > BYTES_W'(BURST_BYTES))
                       ? wb_bytes_left - BYTES_W'(BURST_BYTES) : '0;
      end
      wb_room <= wb_room + (wb_burst_start ? ROOM_W'(BURST_BYTES) : '0)
                         - (wb_read_fire ? ROOM_W'(wb_line_bytes) : '0);
      if (wb_read_fire) begin
        wb_left   <= wb_left - 1'b1;
        wb_offset <= wb_offset_next[BEAT_OFFSET_W-1:0];
        if (wb_group == wb_groups - 1'b1) begin
          wb_group <= '0;
          wb_word  <= wb_word + 1'b1;
        end else begin
          wb_group <= wb_group + 1'b1;
        end
      end
    end
  end

  // Beats the packer sends for the line read now: one for every beat the line
  // completes, and one more for a partial last beat
  assign wb_offset_next = (BEAT_OFFSET_W + 1)'(wb_offset) + (BEAT_OFFSET_W + 1)'(wb_line_bytes);
  assign wb_line_beats  = 2'(wb_offset_next[BEAT_OFFSET_W])
                        + 2'(wb_left == LINES_W'(1) && wb_partial);

  // A read is issued only with room in the data buffer for its beats and for
  // every beat still coming from reads in flight and from the packer
  assign drain.rd_valid  = (wb_state == WB_READ) && (wb_left != '0)
                        && (wb_room > 0 || wb_burst_start)
                        && ((COUNT_W + 1)'(data_count) + wb_coming + (COUNT_W + 1)'(wb_line_beats)
                            <= (COUNT_W + 1)'(DATA_DEPTH));
  assign drain.rd_buffer = wb_token.buffer;
  assign drain.rd_word = wb_word;
  assign drain.rd_group = GROUP_W'(wb_group);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_pending <= '0;
      wb_coming  <= '0;
    end else begin
      wb_pending <= wb_pending + 2'(wb_read_fire) - 2'(drain.rsp_valid);
      wb_coming  <= wb_coming + (wb_read_fire ? (COUNT_W + 1)'(wb_line_beats) : '0)
                              - (COUNT_W + 1)'(data_push);
    end
  end

  // Lanes at or above Zc are written as zero
  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      lane_mask[i] = ((ZC_W'(wb_group) << $clog2(GROUP_LANES)) + ZC_W'(i)) < wb_zc;
    end
  end

  always_ff @(posedge clk) begin
    lane_mask_pipe[0] <= lane_mask;
    last_pipe[0]      <= wb_read_fire && (wb_left == LINES_W'(1));
    for (int s = 1; s < READ_DELAY; s++) begin
      lane_mask_pipe[s] <= lane_mask_pipe[s-1];
      last_pipe[s]      <= last_pipe[s-1];
    end
  end

  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      masked_line[i] = lane_mask_pipe[READ_DELAY-1][i] ? drain.rsp_llr[i] : '0;
    end
  end

  // 8-bit lines go straight to the data buffer, which keeps the write-back
  // timing of the 8-bit format. The select changes only at a CB's set-up,
  // once the packer has sent the last CB's beats.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_bypass <= 1'b1;
    end else if (wb_state == WB_SETUP) begin
      wb_bypass <= (wb_fmt == SB_FMT_8);
    end
  end

  assign data_push = wb_bypass ? drain.rsp_valid : pack_valid;
  assign data_in   = wb_bypass ? AXI_DATA_W'(masked_line) : pack_data;

  // Codes and beats in the stored format
  alm_sb_pack u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     ((wb_state == WB_SETUP) && (wb_fmt != SB_FMT_8)),
      .fmt       (wb_fmt),
      .shift     (wb_shift),
      .line_valid(drain.rsp_valid && !wb_bypass),
      .line_last (last_pipe[READ_DELAY-1]),
      .line      (masked_line),
      .beat_valid(pack_valid),
      .beat_data (pack_data),
      .beat_last (pack_last)
  );

  // Burst descriptors, and one marker after the last CB of each job
  always_comb begin
    burst_in = '0;
    burst_in.job = wb_token.job;
    burst_in.seq = wb_seq;
    burst_in.addr = wb_addr;
    burst_in.len = burst_len(wb_bytes_left);
    burst_in.tail = (wb_bytes_left <= BYTES_W'(BURST_BYTES)) ? wb_bytes_left[BEAT_OFFSET_W-1:0] : '0;
    burst_in.marker = (wb_state == WB_DONE);
    burst_in.failed = wb_job_failed;
    burst_push = wb_burst_start || (wb_state == WB_DONE && wb_token.last_cb && burst_push_ready);
  end

  alm_fifo #(
      .WIDTH       ($bits(burst_t)),
      .DEPTH       (4),
      .FALL_THROUGH(1'b0)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_push),
      .in_ready (burst_push_ready),
      .in_data  (burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst),
      .count    (burst_count)
  );

  // ===========================================================================
  // Data buffer
  // ===========================================================================

  // Lines wait in a register-file RAM behind a four-line head queue. The head
  // is refilled whenever it and the read in flight leave room, so W can take
  // one line per cycle as soon as every line of its burst is counted in.
  logic [RAM_ADDR_W-1:0] ram_write_ptr;
  logic [RAM_ADDR_W-1:0] ram_read_ptr;
  logic [   COUNT_W-1:0] ram_count;
  logic                  ram_read;
  logic                  ram_read_q;
  logic [AXI_DATA_W-1:0] ram_rdata;
  logic [           2:0] head_count;

  // A read never meets the write of the same word, because only stored lines
  // are read and the total never exceeds the RAM's depth
  assign data_ready = (data_count != COUNT_W'(DATA_DEPTH));
  assign ram_read   = (ram_count != '0) && (head_count + 3'(ram_read_q) < 3'(HEAD_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_count    <= '0;
      ram_count     <= '0;
      ram_write_ptr <= '0;
      ram_read_ptr  <= '0;
      ram_read_q    <= 1'b0;
    end else begin
      data_count    <= data_count + COUNT_W'(data_push) - COUNT_W'(data_pop);
      ram_count     <= ram_count + COUNT_W'(data_push) - COUNT_W'(ram_read);
      ram_write_ptr <= ram_write_ptr + RAM_ADDR_W'(data_push);
      ram_read_ptr  <= ram_read_ptr + RAM_ADDR_W'(ram_read);
      ram_read_q    <= ram_read;
    end
  end

  alm_ram_1r1w #(
      .WORDS(DATA_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_wb_data (
      .clk  (clk),
      .re   (ram_read),
      .raddr(ram_read_ptr),
      .rdata(ram_rdata),
      .we   (data_push),
      .waddr(ram_write_ptr),
      .wdata(data_in)
  );

  alm_fifo #(
      .WIDTH       (AXI_DATA_W),
      .DEPTH       (HEAD_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_wb_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ram_read_q),
      .in_ready (head_ready),
      .in_data  (ram_rdata),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_out),
      .count    (head_count)
  );

  // ===========================================================================
  // Write channels
  // ===========================================================================

  aw_state_t                   aw_state;
  logic      [           4:0] w_left;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       burst_ready;
  logic                       burst_killed;
  logic                       error_waiting;
  logic                       aw_withdraw;
  logic                       b_fire;
  logic                       b_error;
  logic      [AXI_STRB_W-1:0] w_last_strb;

  logic            resp_push;
  logic            resp_ready;
  response_t       resp_in;
  logic            resp_valid;
  logic            resp_pop;
  response_t       resp;

  assign aw_fire = harq_wr.aw_valid && harq_wr.aw_ready;
  assign w_fire = harq_wr.w_valid && harq_wr.w_ready;
  assign burst_ready  = burst_valid && !burst.marker
                     && ((COUNT_W + 1)'(data_count) > (COUNT_W + 1)'(burst.len));
  assign burst_killed = kill_armed && (kill_seq == burst.seq) && !burst.marker;

  // A request is held low while an error response is shown at B, because the
  // response may be for this burst's CB and can wait there behind an end marker
  // or for flag room. Once an error of the same CB is taken the request is
  // withdrawn with its data, and otherwise it is raised again.
  assign error_waiting = harq_wr.b_valid && resp_error(harq_wr.b_resp);
  assign aw_withdraw   = (aw_state == AW_ADDR) && b_error && (resp.seq == burst.seq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_state <= AW_IDLE;
    end else begin
      unique case (aw_state)
        AW_IDLE: begin
          if (burst_ready && burst_killed) begin
            aw_state <= AW_DROP;
          end else if (burst_ready && resp_ready && !error_waiting) begin
            aw_state <= AW_ADDR;
          end
        end
        AW_ADDR: begin
          if (aw_fire) begin
            aw_state <= AW_DATA;
          end else if (aw_withdraw) begin
            aw_state <= AW_DROP;
          end
        end
        AW_DATA: begin
          if (w_fire && w_left == 5'd1) begin
            aw_state <= AW_IDLE;
          end
        end
        default: begin
          if (data_pop && w_left == 5'd1) begin
            aw_state <= AW_IDLE;
          end
        end
      endcase
    end
  end

  // Markers pass straight to the response queue. A burst leaves the queue
  // when granted or dropped.
  assign burst_pop = ((aw_state == AW_IDLE)
                      && ((burst_valid && burst.marker && resp_ready)
                          || (burst_ready && burst_killed)))
                  || aw_fire || aw_withdraw;

  always_ff @(posedge clk) begin
    if (aw_state == AW_IDLE) begin
      w_left          <= 5'(burst.len) + 1'b1;
      harq_wr.aw_addr <= burst.addr;
      harq_wr.aw_len  <= burst.len;
      for (int i = 0; i < AXI_STRB_W; i++) begin
        w_last_strb[i] <= (burst.tail == '0) || (BEAT_OFFSET_W'(i) < burst.tail);
      end
    end else if (data_pop) begin
      w_left <= w_left - 1'b1;
    end
  end

  assign harq_wr.aw_valid = (aw_state == AW_ADDR) && !error_waiting;
  assign harq_wr.w_valid  = (aw_state == AW_DATA);
  assign harq_wr.w_data   = data_out;
  assign harq_wr.w_strb   = (w_left == 5'd1) ? w_last_strb : '1;
  assign harq_wr.w_last   = (w_left == 5'd1);
  assign data_pop         = w_fire || ((aw_state == AW_DROP) && data_valid);

  // ===========================================================================
  // Write responses
  // ===========================================================================

  logic        wr_flag_push;
  logic        wr_flag_ready;
  flag_event_t wr_flag_event;
  flag_event_t wr_flag_head;
  logic        job_error;

  always_comb begin
    resp_in        = '0;
    resp_in.marker = burst.marker;
    resp_in.failed = burst.failed;
    resp_in.job    = burst.job;
    resp_in.seq    = burst.seq;
    resp_push      = burst_pop && (burst.marker || aw_fire);
  end

  alm_fifo #(
      .WIDTH       ($bits(response_t)),
      .DEPTH       (B_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resp_push),
      .in_ready (resp_ready),
      .in_data  (resp_in),
      .out_valid(resp_valid),
      .out_ready(resp_pop),
      .out_data (resp),
      .count    (resp_count)
  );

  assign harq_wr.b_ready = resp_valid && !resp.marker && wr_flag_ready && rst_n;
  assign b_fire          = harq_wr.b_valid && harq_wr.b_ready;
  assign b_error         = b_fire && resp_error(harq_wr.b_resp);
  assign resp_pop        = b_fire || (resp_valid && resp.marker);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_error     <= 1'b0;
      kill_armed    <= 1'b0;
      harq.wb_valid <= 1'b0;
    end else begin
      harq.wb_valid <= resp_valid && resp.marker;
      if (resp_valid && resp.marker) begin
        job_error <= 1'b0;
      end else if (b_error) begin
        job_error <= 1'b1;
      end
      if (b_error) begin
        kill_armed <= 1'b1;
      end else if (burst_pop && !burst.marker && burst.seq != kill_seq) begin
        kill_armed <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_error) begin
      kill_seq <= resp.seq;
    end
    harq.wb_job    <= resp.job;
    harq.wb_failed <= resp.failed || job_error;
  end

  assign wr_flag_push = b_error && !job_error;
  always_comb begin
    wr_flag_event                     = '0;
    wr_flag_event.job                 = resp.job;
    wr_flag_event.flags[FLAG_HARQ_WR] = 1'b1;
  end

  alm_fifo #(
      .WIDTH       ($bits(flag_event_t)),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_wr_flags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_flag_push),
      .in_ready (wr_flag_ready),
      .in_data  (wr_flag_event),
      .out_valid(flag_valid),
      .out_ready(flag_ready),
      .out_data (wr_flag_head),
      .count    (wr_flag_count)
  );

  assign flag_job   = wr_flag_head.job;
  assign flag_flags = wr_flag_head.flags;

endmodule
