// =============================================================================
// alm_rr_row.sv : one interleaver row's address walk and write combining
// =============================================================================

module alm_rr_row
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               open,
    input  logic               close,
    input  logic               active,
    input  logic               advance,
    input  logic               two_symbols,
    input  walk_t              walk,
    input  logic   [BUF_W-1:0] buffer,
    input  walk_t              next_walk,
    input  logic               load,
    input  pos_t               load_pos,
    input  logic   [LLR_W-1:0] llr_first,
    input  logic   [LLR_W-1:0] llr_second,
    input  logic               pop,
    input  logic   [BUF_W-1:0] drain_buffer,
    output logic               ok,
    output logic               drain_busy,
    output logic               head_valid,
    output flush_t             head,
    output logic   [      1:0] pushed
);

  // Only the word and lane of the first symbol's position are read
  // verilator lint_off UNUSEDSIGNAL
  pos_t         current;
  // verilator lint_on UNUSEDSIGNAL
  pos_t         second;
  pos_t         following;
  pos_t         second_next;
  pos_t         start;
  pos_t         start_second;
  pos_t         load_second;
  logic         start_same;
  logic         match_q;
  logic         same_q;
  logic         wc_valid;
  flush_t       wc;
  flush_t       wc_next;
  logic         in_wc;
  logic         final_valid;
  flush_t       final_word;
  logic         same_word;
  logic         flush_wc;
  logic         flush_solo;
  flush_t       push_a;
  flush_t       push_b;
  logic         push_a_valid;
  logic         push_b_valid;
  logic   [1:0] pushes;
  flush_t       fifo_mem       [2];
  logic   [1:0] fifo_count;
  logic         fifo_read;
  logic         fifo_write;
  logic         fifo_read_ptr;
  logic         fifo_write_ptr;

  // The next position and both word comparisons are kept in registers, so
  // that the accept decision and the combining multiplexers start from flops
  // and the beat's symbol count.
  assign following = two_symbols ? step(second, walk) : second;
  assign second_next = step(following, walk);
  assign load_second = step(load_pos, next_walk);

  assign in_wc = wc_valid && match_q;
  assign same_word = same_q;

  // Flush decisions for one beat
  always_comb begin
    flush_wc     = wc_valid && (!in_wc || (two_symbols && !same_word));
    flush_solo   = two_symbols && !in_wc && !same_word;
    push_a       = in_wc ? merge(wc, LANE_BITS'(current.lane), llr_first) : wc;
    push_b       = single(current.word, current.lane, llr_first);
    push_a_valid = flush_wc || flush_solo;
    push_b_valid = flush_wc && flush_solo;
    if (!flush_wc) begin
      push_a = push_b;
    end

    if (!two_symbols) begin
      wc_next = in_wc ? merge(wc, LANE_BITS'(current.lane), llr_first) :
          single(current.word, current.lane, llr_first);
    end else if (in_wc && same_word) begin
      wc_next = merge(merge(wc, LANE_BITS'(current.lane), llr_first), LANE_BITS'(second.lane),
                      llr_second);
    end else if (same_word) begin
      wc_next =
          merge(single(current.word, current.lane, llr_first), LANE_BITS'(second.lane), llr_second);
    end else begin
      wc_next = single(second.word, second.lane, llr_second);
    end

    push_a.buffer  = buffer;
    push_b.buffer  = buffer;
    wc_next.buffer = buffer;
    pushes         = 2'(push_a_valid) + 2'(push_b_valid);
  end

  assign ok         = !active || ({1'b0, pushes} + {1'b0, fifo_count} <= 3'd2);
  assign fifo_write = advance && active;
  assign fifo_read  = pop && !final_valid;
  assign pushed     = fifo_write ? pushes + 2'(close) : 2'd0;

  // ---------------------------------------------------------------------------
  // Position and combining register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wc_valid <= 1'b0;
    end else if (close) begin
      wc_valid <= 1'b0;
    end else if (fifo_write) begin
      wc_valid <= 1'b1;
    end
  end

  // The next CB's start is held from the row-start pipeline until the current
  // CB's last beat, so the row takes the next CB's first beat in the cycle after.
  always_ff @(posedge clk) begin
    if (load) begin
      start        <= load_pos;
      start_second <= load_second;
      start_same   <= same_place(load_pos.word, load_pos.lane, load_second.word, load_second.lane);
    end
  end

  always_ff @(posedge clk) begin
    if (open) begin
      current <= start;
    end else if (advance) begin
      current <= following;
    end
    if (open) begin
      second <= start_second;
      same_q <= start_same;
    end else if (advance) begin
      second <= second_next;
      same_q <= same_place(following.word, following.lane, second_next.word, second_next.lane);
    end
    if (fifo_write) begin
      wc      <= wc_next;
      match_q <= (wc_next.word == following.word) && (wc_next.group == group_of(following.lane));
    end
  end

  // ---------------------------------------------------------------------------
  // Final word of the closed CB
  // ---------------------------------------------------------------------------

  // The combining word left by the last beat waits here for its bank, ahead of
  // the queue, so the queue keeps its room for the next CB's flushes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
    end else if (close && fifo_write) begin
      final_valid <= 1'b1;
    end else if (pop) begin
      final_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (close && fifo_write) begin
      final_word <= wc_next;
    end
  end

  assign drain_busy = (final_valid && final_word.buffer == drain_buffer)
                    || (fifo_count != 2'd0 && fifo_mem[fifo_read_ptr].buffer == drain_buffer)
                    || (fifo_count == 2'd2 && fifo_mem[!fifo_read_ptr].buffer == drain_buffer);

  // ---------------------------------------------------------------------------
  // Flush queue, up to two pushes per cycle
  // ---------------------------------------------------------------------------

  assign head_valid = final_valid || (fifo_count != 2'd0);
  assign head       = final_valid ? final_word : fifo_mem[fifo_read_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count     <= '0;
      fifo_read_ptr  <= 1'b0;
      fifo_write_ptr <= 1'b0;
    end else begin
      fifo_count <= fifo_count + (fifo_write ? pushes : 2'd0) - 2'(fifo_read);
      if (fifo_read) begin
        fifo_read_ptr <= !fifo_read_ptr;
      end
      if (fifo_write) begin
        fifo_write_ptr <= fifo_write_ptr ^ (pushes == 2'd1);
      end
    end
  end

  // Free slots take the candidate flushes every cycle, and only the count
  // and pointer follow the accept decision. This keeps the wide accept
  // fan-out off the queue storage.
  always_ff @(posedge clk) begin
    if (fifo_count == 2'd0) begin
      fifo_mem[fifo_write_ptr]  <= push_a;
      fifo_mem[!fifo_write_ptr] <= push_b;
    end else if (fifo_count == 2'd1) begin
      fifo_mem[fifo_write_ptr] <= push_a;
    end
  end

endmodule
