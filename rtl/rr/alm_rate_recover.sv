// =============================================================================
// alm_rate_recover.sv : circular-buffer addressing and LLR combining
// =============================================================================

module alm_rate_recover
  import alm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          alm_slot_if.reader      slots,
          alm_slot_rd_if.reader   slot_rd,
          alm_stream_if.sink      cb_in,
          alm_cbb_rmw_if.combiner rmw
);

  localparam int MAX_ROWS = 8;
  localparam int ROW_INDEX_W = $clog2(MAX_ROWS);
  localparam int QUOTIENT_W = 7;
  localparam int SETUP_DEPTH = QUOTIENT_W + 1;
  localparam int LANE_BITS = $clog2(GROUP_LANES);
  localparam int DIVIDEND_W = NCB_W + 1;
  localparam int LLR_INDEX_W = $clog2(FE_LLRS);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_STREAM,
    ST_FINAL,
    ST_DRAIN,
    ST_DONE
  } state_t;

  // position in filler-free and buffer coordinates
  typedef struct packed {
    logic [NCB_W-1:0]  q;
    logic [WORD_W-1:0] word;
    logic [ZC_W-1:0]   lane;
  } pos_t;

  // per-CB walk constants
  typedef struct packed {
    logic [NCB_W-1:0]  ncb_last;
    logic [NCB_W-1:0]  fill_last;
    logic              fill_edge;
    logic [ZC_W-1:0]   zc_last;
    logic [WORD_W-1:0] jump_word;
    logic [WORD_W-1:0] wrap_word;
  } walk_t;

  // one word of new LLRs on its way to a bank
  typedef struct packed {
    logic [WORD_W-1:0]                 word;
    logic [GROUP_W-1:0]                group;
    logic [GROUP_LANES-1:0]            mask;
    logic [GROUP_LANES-1:0][LLR_W-1:0] llr;
  } flush_t;

  // a flush inside its bank pipeline
  typedef struct packed {
    logic [WORD_W-1:0]                 word;
    logic [GROUP_LANES-1:0]            mask;
    logic [GROUP_LANES-1:0][LLR_W-1:0] llr;
  } bank_op_t;

  typedef logic [GROUP_LANES-1:0][ACC_W-1:0] bank_word_t;

  function automatic pos_t step(pos_t current, walk_t walk);
    pos_t following;
    following.q    = current.q + 1'b1;
    following.word = current.word;
    following.lane = current.lane + 1'b1;
    if (current.q == walk.ncb_last) begin
      following.q    = '0;
      following.word = walk.wrap_word;
      following.lane = '0;
    end else if (walk.fill_edge && current.q == walk.fill_last) begin
      following.word = walk.jump_word;
      following.lane = '0;
    end else if (current.lane == walk.zc_last) begin
      following.word = current.word + 1'b1;
      following.lane = '0;
    end
    return following;
  endfunction

  function automatic logic [GROUP_W-1:0] group_of(logic [ZC_W-1:0] lane);
    return GROUP_W'(lane >> LANE_BITS);
  endfunction

  function automatic logic same_place(logic [WORD_W-1:0] word, logic [ZC_W-1:0] lane,
                                      logic [WORD_W-1:0] other_word, logic [ZC_W-1:0] other_lane);
    return (word == other_word) && (group_of(lane) == group_of(other_lane));
  endfunction

  function automatic flush_t merge(flush_t entry, logic [LANE_BITS-1:0] slot,
                                   logic [LLR_W-1:0] llr);
    flush_t merged;
    merged            = entry;
    merged.mask[slot] = 1'b1;
    merged.llr[slot]  = llr;
    return merged;
  endfunction

  function automatic flush_t single(logic [WORD_W-1:0] word, logic [ZC_W-1:0] lane,
                                    logic [LLR_W-1:0] llr);
    flush_t entry;
    entry.word  = word;
    entry.group = group_of(lane);
    entry.mask  = '0;
    entry.llr   = '0;
    return merge(entry, LANE_BITS'(lane), llr);
  endfunction

  state_t                                     state;
  logic                                       beat_valid;
  logic                                       beat_ready;
  logic                                       beat_fire;
  logic       [     SLOT_W-1:0]               head_slot;
  logic       [            1:0]               input_count;
  logic                                       input_ready;

  // The symbol fields of a beat and most job fields are read only by the
  // bound checker or by other units.
  // verilator lint_off UNUSEDSIGNAL
  cb_beat_t                                   beat;
  rr_slot_t                                   head_param;
  logic       [            1:0]               row_pushes         [   MAX_ROWS];
  logic                                       unused_input_count;
  // verilator lint_on UNUSEDSIGNAL

  // per-CB configuration
  walk_t                                      walk;
  logic                                       skip;
  logic                                       two_symbols;
  logic       [            3:0]               qm;
  logic       [      NCB_W-1:0]               ncb_free;
  logic       [      NCB_W-1:0]               fill_start;
  logic       [        K_W-1:0]               filler;
  logic       [       ZC_W-1:0]               zc;
  logic       [      NCB_W-1:0]               row_offset;

  // setup pipeline
  logic       [  ROW_INDEX_W:0]               gen_count;
  logic       [      NCB_W-1:0]               gen_q;
  logic       [            4:0]               setup_count;
  logic                                       stage_valid        [SETUP_DEPTH];
  logic       [ROW_INDEX_W-1:0]               stage_row          [SETUP_DEPTH];
  logic       [      NCB_W-1:0]               stage_q            [SETUP_DEPTH];
  logic       [ DIVIDEND_W-1:0]               stage_rem          [SETUP_DEPTH];
  logic       [ QUOTIENT_W-1:0]               stage_quotient     [SETUP_DEPTH];
  logic                                       load_valid;
  logic       [ROW_INDEX_W-1:0]               load_row;
  pos_t                                       load_pos;

  // rows
  logic       [   MAX_ROWS-1:0]               row_active;
  logic       [   MAX_ROWS-1:0]               row_ok;
  logic       [   MAX_ROWS-1:0]               final_ok;
  logic       [   MAX_ROWS-1:0]               row_empty;
  logic       [   MAX_ROWS-1:0]               head_valid;
  flush_t                                     head               [   MAX_ROWS];
  logic       [   MAX_ROWS-1:0]               pop;
  logic                                       final_fire;

  // banks
  logic       [LANE_GROUPS-1:0][MAX_ROWS-1:0] grant;
  logic       [LANE_GROUPS-1:0]               bank_idle;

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
          if (skip || (setup_count == 5'(SETUP_DEPTH) + 5'(qm))) begin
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
      two_symbols <= head_param.layers_minus_1[0];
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

  // Row i starts at (q0 + i * E/Qm) mod ncb_free. The rows are generated one
  // per cycle by repeated addition, mapped past the fillers, and split into
  // word and lane by a restoring division with one quotient bit per stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_count   <= '0;
      setup_count <= '0;
    end else if (state == ST_SETUP) begin
      setup_count <= setup_count + 1'b1;
      if (gen_count != (ROW_INDEX_W + 1)'(qm)) begin
        gen_count <= gen_count + 1'b1;
      end
    end else begin
      gen_count   <= '0;
      setup_count <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE) begin
      gen_q <= head_param.q0;
    end else if (state == ST_SETUP) begin
      gen_q <= ((gen_q + row_offset) >= ncb_free) ? gen_q + row_offset - ncb_free
                                                  : gen_q + row_offset;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SETUP_DEPTH; s++) begin
        stage_valid[s] <= 1'b0;
      end
    end else begin
      stage_valid[0] <= (state == ST_SETUP) && !skip && (gen_count != (ROW_INDEX_W + 1)'(qm));
      for (int s = 1; s < SETUP_DEPTH; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    // filler-free to circular-buffer position
    stage_row[0] <= gen_count[ROW_INDEX_W-1:0];
    stage_q[0] <= gen_q;
    stage_rem[0]      <= (gen_q < fill_start) ? DIVIDEND_W'(gen_q)
                                              : DIVIDEND_W'(gen_q) + DIVIDEND_W'(filler);
    stage_quotient[0] <= '0;

    // quotient bits, most significant first
    for (int s = 1; s < SETUP_DEPTH; s++) begin
      stage_row[s]      <= stage_row[s-1];
      stage_q[s]        <= stage_q[s-1];
      stage_rem[s]      <= stage_rem[s-1];
      stage_quotient[s] <= stage_quotient[s-1];
      if (s <= QUOTIENT_W) begin
        if (stage_rem[s-1] >= (DIVIDEND_W'(zc) << (QUOTIENT_W - s))) begin
          stage_rem[s]                    <= stage_rem[s-1] - (DIVIDEND_W'(zc) << (QUOTIENT_W - s));
          stage_quotient[s][QUOTIENT_W-s] <= 1'b1;
        end
      end
    end
  end

  assign load_valid    = stage_valid[SETUP_DEPTH-1];
  assign load_row      = stage_row[SETUP_DEPTH-1];
  assign load_pos.q    = stage_q[SETUP_DEPTH-1];
  assign load_pos.word = WORD_W'(stage_quotient[SETUP_DEPTH-1]);
  assign load_pos.lane = ZC_W'(stage_rem[SETUP_DEPTH-1]);

  // ---------------------------------------------------------------------------
  // Row address generators and write combining
  // ---------------------------------------------------------------------------

  for (genvar k = 0; k < MAX_ROWS; k++) begin : g_row
    pos_t               current;
    pos_t               second;
    pos_t               following;
    pos_t               second_next;
    pos_t               second_setup;
    logic               match_q;
    logic               same_q;
    logic   [LLR_W-1:0] llr_first;
    logic   [LLR_W-1:0] llr_second;
    logic               wc_valid;
    flush_t             wc;
    flush_t             wc_next;
    logic               wc_next_valid;
    logic               in_wc;
    logic               same_word;
    logic               flush_wc;
    logic               flush_solo;
    flush_t             push_a;
    flush_t             push_b;
    logic               push_a_valid;
    logic               push_b_valid;
    logic   [      1:0] pushes;
    flush_t             fifo_mem      [2];
    logic   [      1:0] fifo_count;
    logic               fifo_read;
    logic               fifo_write;

    // The next position and both word comparisons are kept in registers, so
    // that the accept decision and the combining multiplexers start from flops.
    assign following = two_symbols ? step(second, walk) : second;
    assign second_next = step(following, walk);
    assign second_setup = step(current, walk);
    assign llr_first = beat.llr[k];
    assign llr_second = beat.llr[LLR_INDEX_W'(qm)+LLR_INDEX_W'(k)];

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
        wc_next = merge(single(current.word, current.lane, llr_first), LANE_BITS'(second.lane),
                        llr_second);
      end else begin
        wc_next = single(second.word, second.lane, llr_second);
      end
      wc_next_valid = 1'b1;

      if (state == ST_FINAL) begin
        push_a        = wc;
        push_a_valid  = wc_valid;
        push_b_valid  = 1'b0;
        wc_next_valid = 1'b0;
      end

      pushes = 2'(push_a_valid) + 2'(push_b_valid);
    end

    assign row_ok[k]     = !row_active[k] || ({1'b0, pushes} + {1'b0, fifo_count} <= 3'd2);
    assign final_ok[k]   = !wc_valid || (fifo_count != 2'd2);
    assign row_empty[k]  = (fifo_count == 2'd0);
    assign head_valid[k] = (fifo_count != 2'd0);
    assign fifo_write    = (beat_fire && !skip && row_active[k]) || final_fire;
    assign fifo_read     = pop[k];
    assign row_pushes[k] = fifo_write ? pushes : 2'd0;

    // Position and combining register
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wc_valid <= 1'b0;
      end else if (state == ST_SETUP) begin
        wc_valid <= 1'b0;
      end else if (fifo_write) begin
        wc_valid <= wc_next_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (load_valid && load_row == ROW_INDEX_W'(k)) begin
        current <= load_pos;
      end else if (beat_fire && !skip) begin
        current <= following;
      end
      if (state == ST_SETUP) begin
        second <= second_setup;
        same_q <= same_place(current.word, current.lane, second_setup.word, second_setup.lane);
      end else if (beat_fire && !skip) begin
        second <= second_next;
        same_q <= same_place(following.word, following.lane, second_next.word, second_next.lane);
      end
      if (fifo_write) begin
        wc      <= wc_next;
        match_q <= (wc_next.word == following.word) && (wc_next.group == group_of(following.lane));
      end
    end

    // Flush queue, up to two pushes per cycle
    logic fifo_read_ptr;
    logic fifo_write_ptr;

    assign head[k] = fifo_mem[fifo_read_ptr];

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
  end

  // ---------------------------------------------------------------------------
  // Bank read-modify-write
  // ---------------------------------------------------------------------------

  // A bank reads only in a cycle that no write needs, so the reads run up to
  // two ahead of the writes. A read of a word whose previous update is written in
  // the next cycle takes that update's sum instead of the stale RAM data.
  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_bank
    logic       [MAX_ROWS-1:0] request;
    logic                      read_slot;
    logic                      issue;
    logic                      take;
    bank_op_t                  selected;
    logic                      pick_valid;
    bank_op_t                  pick;
    logic                      first_valid;
    bank_op_t                  first_op;
    logic                      second_valid;
    bank_op_t                  second_op;
    logic                      forward_valid;
    logic       [  WORD_W-1:0] forward_word;
    bank_word_t                forward_data;
    bank_word_t                base;
    bank_word_t                sum;

    always_comb begin
      for (int k = 0; k < MAX_ROWS; k++) begin
        request[k] = head_valid[k] && (head[k].group == GROUP_W'(g));
      end
    end

    // Lowest row first, into a pick register that drives the bank address
    always_comb begin
      grant[g] = '0;
      selected = '{word: head[0].word, mask: head[0].mask, llr: head[0].llr};
      for (int k = MAX_ROWS - 1; k >= 0; k--) begin
        if (request[k]) begin
          grant[g] = '0;
          grant[g][k] = 1'b1;
          selected = '{word: head[k].word, mask: head[k].mask, llr: head[k].llr};
        end
      end
      if (!take) begin
        grant[g] = '0;
      end
    end

    assign read_slot = !second_valid;
    assign issue     = pick_valid && read_slot;
    assign take      = !pick_valid || issue;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pick_valid    <= 1'b0;
        first_valid   <= 1'b0;
        second_valid  <= 1'b0;
        forward_valid <= 1'b0;
      end else begin
        if (take) begin
          pick_valid <= |request;
        end
        first_valid   <= issue;
        second_valid  <= first_valid;
        forward_valid <= second_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        pick <= selected;
      end
      first_op     <= pick;
      second_op    <= first_op;
      forward_word <= second_op.word;
      forward_data <= sum;
    end

    always_comb begin
      base = (forward_valid && forward_word == second_op.word) ? forward_data : rmw.rdata[g];
      for (int i = 0; i < GROUP_LANES; i++) begin
        sum[i] = base[i] + (second_op.mask[i] ? ACC_W'($signed(second_op.llr[i])) : '0);
      end
    end

    assign rmw.rd[g]      = issue;
    assign rmw.wr[g]      = second_valid;
    assign rmw.rd_addr[g] = pick.word;
    assign rmw.wr_addr[g] = second_op.word;
    assign rmw.wdata[g]   = sum;
    assign bank_idle[g]   = !pick_valid && !first_valid && !second_valid;
  end

  always_comb begin
    pop = '0;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      pop = pop | grant[g];
    end
  end

endmodule
