// =============================================================================
// alm_dec_order_formal.sv : proof harness for decoder-core token order
// =============================================================================

// Sizes as built: DEC_CORES = 2, ORDER_DEPTH = 8, CORE_ENTRIES = 2 and
// P = 384. The dispatch, the per-core readout logic, the core queues and the
// unpacker are the shipped RTL. The CB buffer pool and both cores are free
// environments bound only by their port protocols.

// Bit-buffer stand-in. No property depends on the stored bits.
module alm_ram_1r1w #(
    parameter  int WORDS         = 64,
    parameter  int WIDTH         = 32,
    parameter  bit CONTROL_STAGE = 1'b0,
    parameter  int TILE_GROUP    = 4,
    localparam int AddrWidth     = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                 clk,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule

// Packer stand-in. The chunk stream is taken whenever the free ready says so.
module alm_deseg_pack
  import alm_pkg::*;
  import alm_out_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 chunk_valid,
    output logic                                 chunk_ready,
    input  deseg_chunk_t                         chunk,
    input  logic                [BYTE_CNT_W-1:0] job_bytes,
    input  logic                                 job_crc24,
           alm_stream_if.source                  payload,
           alm_stream_if.source                  cb_status
);

  (* anyseq *) logic free_ready;

  assign chunk_ready     = free_ready;
  assign payload.valid   = 1'b0;
  assign payload.data    = '0;
  assign cb_status.valid = 1'b0;
  assign cb_status.data  = '0;

endmodule

module alm_dec_order_formal
  import alm_pkg::*;
  import alm_out_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    // CB buffer pool
    input logic                                     pool_valid,
    input cb_token_t                                pool_token,
    input logic                                     pool_rsp_valid,
    // core choices
    input logic         [DEC_CORES-1:0]             core_req,
    input logic         [DEC_CORES-1:0][ COL_W-1:0] core_req_column,
    input logic         [DEC_CORES-1:0]             core_release,
    input logic         [DEC_CORES-1:0]             core_col_valid,
    input logic         [DEC_CORES-1:0]             core_col_last,
    input logic         [DEC_CORES-1:0][     P-1:0] core_col_bits,
    input logic         [DEC_CORES-1:0]             core_done_valid,
    input logic         [DEC_CORES-1:0]             core_done_commit,
    input logic         [DEC_CORES-1:0][ITER_W-1:0] core_done_iterations,
    input logic         [DEC_CORES-1:0]             core_done_last_cb,
    // slot read ports
    input crc_slot_t    [DEC_CORES-1:0]             crc_fields,
    input unpack_slot_t                             unpack_fields,
    input pack_slot_t                               pack_fields
);

  localparam int HalfWords = CB_COLS_MAX;
  localparam int TokenBound = DEC_CORES * (CORE_ENTRIES + 1);
  localparam int Seqs = 16;
  localparam int SeqW = $clog2(Seqs);
  localparam int PendingW = $clog2(CORE_ENTRIES + 1);
  localparam int OrderPtrW = $clog2(ORDER_DEPTH);
  localparam int ProductW = 16;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  alm_stream_if #(.T(cb_token_t))     dec_token (.clk(clk), .rst_n(rst_n));
  alm_cbb_col_if                      dec_col ();
  alm_stream_if #(.T(cb_token_t))     core_token [DEC_CORES] (.clk(clk), .rst_n(rst_n));
  alm_cbb_col_if                      core_col [DEC_CORES] ();
  alm_stream_if #(.T(dec_order_t))    order (.clk(clk), .rst_n(rst_n));
  alm_readout_if                      readout [DEC_CORES] ();
  alm_slot_rd_if #(.T(crc_slot_t))    crc_rd [DEC_CORES] ();
  alm_slot_rd_if #(.T(unpack_slot_t)) unpack_rd ();
  alm_slot_rd_if #(.T(pack_slot_t))   pack_rd ();
  alm_slot_view_if                    slot_view ();
  alm_stream_if #(.T(payload_beat_t)) payload (.clk(clk), .rst_n(rst_n));
  alm_stream_if #(.T(cb_status_t))    cb_status (.clk(clk), .rst_n(rst_n));

  (* anyseq *) logic [P-1:0][LLR_W-1:0] pool_rsp_llr;

  assign dec_token.valid   = pool_valid;
  assign dec_token.data    = pool_token;
  assign dec_col.rsp_valid = pool_rsp_valid;
  assign dec_col.rsp_llr   = pool_rsp_llr;

  assign unpack_rd.fields  = unpack_fields;
  assign pack_rd.fields    = pack_fields;
  assign payload.ready     = 1'b1;
  assign cb_status.ready   = 1'b1;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_view.param[s]  = '0;
      slot_view.status[s] = '0;
    end
  end

  alm_dec_dispatch u_dispatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .dec_token (dec_token),
      .dec_col   (dec_col),
      .core_token(core_token),
      .core_col  (core_col),
      .order     (order)
  );

  alm_crc_deseg u_deseg (
      .clk      (clk),
      .rst_n    (rst_n),
      .crc_rd   (crc_rd),
      .unpack_rd(unpack_rd),
      .pack_rd  (pack_rd),
      .slot_view(slot_view),
      .readout  (readout),
      .order    (order),
      .payload  (payload),
      .cb_status(cb_status)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start and in any later cycle
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) !first || !rst_n);

  // ---------------------------------------------------------------------------
  // Pool
  // ---------------------------------------------------------------------------

  // A token is held until taken, and a slot holds a lifting size and a CB of
  // at most the column limit
  m_pool_hold   : assume property (@(posedge clk) first || !rst_n || !$past(rst_n)
                                   || !$past(dec_token.valid && !dec_token.ready)
                                   || (dec_token.valid && dec_token.data == $past(dec_token.data)));
  m_unpack_slot : assume property (@(posedge clk) unpack_fields.zc != '0
                                   && unpack_fields.k_prime > K_W'(24)
                                   && ProductW'(unpack_fields.k_prime)
                                      <= ProductW'(HalfWords) * ProductW'(unpack_fields.zc));

  // ---------------------------------------------------------------------------
  // Tokens in hand-off order
  // ---------------------------------------------------------------------------

  // Every token handed off gets the next number, which keeps its core, job,
  // CB and, once its core has decided, whether it was skipped
  logic                 handoff;
  logic [DEC_CORES-1:0] token_take;
  logic [ CORE_W-1:0]   taker;
  logic                 take;
  deseg_cb_t            taken;
  logic [   SeqW-1:0]   handed;
  logic [   SeqW-1:0]   unpacked;
  logic [   SeqW-1:0]   in_flight;
  logic [   Seqs-1:0][CORE_W-1:0] seq_core;
  logic [   Seqs-1:0][ SEQ_W-1:0] seq_job;
  logic [   Seqs-1:0][  CB_W-1:0] seq_cb;
  logic [   Seqs-1:0]             seq_skip;
  logic [   Seqs-1:0]             seq_decided;
  logic [ CORE_W-1:0]   oldest_core;

  assign handoff     = dec_token.valid && dec_token.ready;
  assign take        = u_deseg.cbq_out_valid && u_deseg.cbq_out_ready;
  assign taken       = u_deseg.cbq_out;
  assign in_flight   = handed - unpacked;
  assign oldest_core = seq_core[unpacked];

  always_comb begin
    taker = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      if (token_take[c]) begin
        taker = CORE_W'(c);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cores
  // ---------------------------------------------------------------------------

  // A core is idle, copying its CB until it releases the buffer, or working:
  // readouts of the token's columns in order, each followed by a done, until
  // a done commits or skips. A skip comes only before any column.
  localparam logic [1:0] Idle = 2'd0;
  localparam logic [1:0] Copy = 2'd1;
  localparam logic [1:0] Work = 2'd2;

  logic      [DEC_CORES-1:0][         1:0] phase;
  cb_token_t [DEC_CORES-1:0]               held;
  logic      [DEC_CORES-1:0][    SeqW-1:0] held_seq;
  logic      [DEC_CORES-1:0][         4:0] next_column;
  logic      [DEC_CORES-1:0]               await_done;
  logic      [DEC_CORES-1:0]               columns_sent;
  logic      [DEC_CORES-1:0][PendingW-1:0] pending;
  logic      [CORE_ENTRIES-1:0][DEC_CORES-1:0][SeqW-1:0] queued_seq;
  logic      [DEC_CORES-1:0]               final_done;
  logic      [DEC_CORES-1:0]               done_fire;
  logic      [DEC_CORES-1:0]               col_fire;
  logic      [DEC_CORES-1:0]               core_pop;

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    assign core_token[c].ready        = (phase[c] == Idle);

    assign core_col[c].req            = core_req[c];
    assign core_col[c].req_buffer     = held[c].buffer;
    assign core_col[c].req_column     = core_req_column[c];
    assign core_col[c].release_valid  = core_release[c];
    assign core_col[c].release_buffer = held[c].buffer;

    assign crc_rd[c].fields           = crc_fields[c];

    assign readout[c].col_valid       = core_col_valid[c];
    assign readout[c].col.job         = held[c].job;
    assign readout[c].col.cb          = held[c].cb;
    assign readout[c].col.column      = next_column[c];
    assign readout[c].col.bits        = core_col_bits[c];
    assign readout[c].col.last        = core_col_last[c];
    assign readout[c].done_valid      = core_done_valid[c];
    assign readout[c].done.job        = held[c].job;
    assign readout[c].done.cb         = held[c].cb;
    assign readout[c].done.skip       = !await_done[c];
    assign readout[c].done.commit     = core_done_commit[c];
    assign readout[c].done.iterations = core_done_iterations[c];
    assign readout[c].done.last_cb    = core_done_last_cb[c];

    assign token_take[c] = core_token[c].valid && core_token[c].ready;
    assign col_fire[c]   = readout[c].col_valid && readout[c].col_ready;
    assign done_fire[c]  = readout[c].done_valid && readout[c].done_ready;
    assign final_done[c] = done_fire[c] && (readout[c].done.skip || readout[c].done.commit);
    assign core_pop[c]   = take && (taken.core == CORE_W'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase[c]        <= Idle;
        next_column[c]  <= '0;
        await_done[c]   <= 1'b0;
        columns_sent[c] <= 1'b0;
        pending[c]      <= '0;
      end else begin
        if (token_take[c]) begin
          phase[c]        <= Copy;
          held[c]         <= core_token[c].data;
          held_seq[c]     <= handed;
          columns_sent[c] <= 1'b0;
        end
        if (phase[c] == Copy && core_release[c]) begin
          phase[c] <= Work;
        end
        if (col_fire[c]) begin
          columns_sent[c] <= 1'b1;
          next_column[c]  <= readout[c].col.last ? '0 : next_column[c] + 1'b1;
          await_done[c]   <= readout[c].col.last;
        end
        if (done_fire[c]) begin
          await_done[c] <= 1'b0;
        end
        if (final_done[c]) begin
          phase[c]        <= Idle;
          columns_sent[c] <= 1'b0;
        end
        pending[c] <= pending[c] + PendingW'(final_done[c]) - PendingW'(core_pop[c]);
      end
    end

    // Column reads and the release only while copying, for the held buffer
    m_req       : assume property (@(posedge clk) !core_req[c]
                                   || (phase[c] == Copy && !held[c].skip));
    m_release   : assume property (@(posedge clk) !core_release[c] || phase[c] == Copy);

    // Columns in order, the last one at the latest at the CB's column limit,
    // none of a skipped token and none while a done is owed
    m_col       : assume property (@(posedge clk) !core_col_valid[c]
                                   || (phase[c] == Work && !held[c].skip && !await_done[c]));
    m_col_last  : assume property (@(posedge clk) !core_col_valid[c]
                                   || next_column[c] != 5'(HalfWords - 1) || core_col_last[c]);
    m_col_hold  : assume property (@(posedge clk) first || !rst_n || !$past(rst_n)
                                   || !$past(readout[c].col_valid && !readout[c].col_ready)
                                   || (core_col_valid[c]
                                       && core_col_last[c] == $past(core_col_last[c])));

    // A done follows each readout, or skips a token that sent no column
    m_done      : assume property (@(posedge clk) !core_done_valid[c]
                                   || (phase[c] == Work && !core_col_valid[c]
                                       && (await_done[c] || (!columns_sent[c]
                                                             && next_column[c] == '0))));
    m_done_hold : assume property (@(posedge clk) first || !rst_n || !$past(rst_n)
                                   || !$past(readout[c].done_valid && !readout[c].done_ready)
                                   || (core_done_valid[c]
                                       && core_done_commit[c] == $past(core_done_commit[c])));
  end

  // Numbers of each core's queued tokens, oldest first
  always_ff @(posedge clk) begin
    for (int c = 0; c < DEC_CORES; c++) begin
      if (core_pop[c]) begin
        for (int e = 0; e < CORE_ENTRIES - 1; e++) begin
          queued_seq[e][c] <= queued_seq[e+1][c];
        end
      end
      if (final_done[c]) begin
        queued_seq[pending[c]-PendingW'(core_pop[c])][c] <= held_seq[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed   <= '0;
      unpacked <= '0;
    end else begin
      if (handoff) begin
        seq_core[handed]    <= taker;
        seq_job[handed]     <= dec_token.data.job;
        seq_cb[handed]      <= dec_token.data.cb;
        seq_decided[handed] <= 1'b0;
        handed              <= handed + 1'b1;
      end
      for (int c = 0; c < DEC_CORES; c++) begin
        if (final_done[c]) begin
          seq_skip[held_seq[c]]    <= !await_done[c];
          seq_decided[held_seq[c]] <= 1'b1;
        end
      end
      if (take) begin
        unpacked <= unpacked + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit-buffer halves held by committed entries
  // ---------------------------------------------------------------------------

  logic [DEC_CORES-1:0][1:0] locked;
  logic [DEC_CORES-1:0]      write_half;
  logic                      unpacking;
  logic [   CORE_W-1:0]      unpack_core;
  logic                      unpack_half;
  logic [DEC_CORES-1:0]      commit_push;

  function automatic logic half_of(logic [BIT_BUF_AW-1:0] address);
    return address >= BIT_BUF_AW'(HalfWords);
  endfunction

  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      commit_push[c] = u_deseg.entry_valid[c] && u_deseg.entry_ready[c] && !u_deseg.entry[c].skip;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked    <= '0;
      unpacking <= 1'b0;
    end else begin
      for (int c = 0; c < DEC_CORES; c++) begin
        if (u_deseg.buffer_we[c]) begin
          write_half[c] <= half_of(u_deseg.buffer_waddr[c]);
        end
        if (commit_push[c]) begin
          locked[c][write_half[c]] <= 1'b1;
        end
        if (u_deseg.buffer_release[c]) begin
          locked[c][unpack_half] <= 1'b0;
        end
      end
      if (u_deseg.release_half) begin
        unpacking <= 1'b0;
      end
      if (take && !taken.skip) begin
        unpacking   <= 1'b1;
        unpack_core <= taken.core;
        unpack_half <= taken.half;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Every token handed off leaves the unpacker once, in hand-off order, with
  // its own job, CB, core and decision
  a_take_handed : assert property (@(posedge clk) !rst_n || !take || in_flight != '0);
  a_take_order  : assert property (@(posedge clk) !rst_n || !take
                                   || (seq_decided[unpacked] && taken.job == seq_job[unpacked]
                                       && taken.cb == seq_cb[unpacked]
                                       && taken.core == seq_core[unpacked]
                                       && taken.skip == seq_skip[unpacked]));

  // Each core holds at most three tokens, so the order FIFO never fills
  a_tokens_held : assert property (@(posedge clk) !rst_n || in_flight <= SeqW'(TokenBound));
  a_order_room  : assert property (@(posedge clk) !rst_n || u_dispatch.order_room);

  // The core of the oldest token is never held up by its queue, and once that
  // token's entry is queued it is offered to the unpacker at once
  a_oldest_room  : assert property (@(posedge clk) !rst_n || in_flight == '0
                                    || pending[oldest_core] != '0
                                    || (u_deseg.entry_ready[oldest_core]
                                        && u_deseg.core_halves_busy[oldest_core] != 2'd2));
  a_oldest_offer : assert property (@(posedge clk) !rst_n || in_flight == '0
                                    || pending[oldest_core] == '0 || u_deseg.cbq_out_valid);

  // A committed entry's half is written by its own readout only, read while
  // it is held and released once, after it was taken
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_halves
    a_no_overwrite : assert property (@(posedge clk) !rst_n || !u_deseg.buffer_we[c]
                                      || !locked[c][half_of(u_deseg.buffer_waddr[c])]);
    a_commit_half  : assert property (@(posedge clk) !rst_n || !commit_push[c]
                                      || (u_deseg.entry[c].half == write_half[c]
                                          && !locked[c][write_half[c]]));
    a_release      : assert property (@(posedge clk) !rst_n || !u_deseg.buffer_release[c]
                                      || (unpacking && unpack_core == CORE_W'(c)
                                          && locked[c][unpack_half]));
  end

  a_read_held : assert property (@(posedge clk) !rst_n || !u_deseg.ram_re
                                 || (take ? (u_deseg.ram_core == taken.core
                                             && half_of(u_deseg.ram_raddr) == taken.half
                                             && locked[taken.core][taken.half])
                                          : (unpacking && u_deseg.ram_core == unpack_core
                                             && half_of(u_deseg.ram_raddr) == unpack_half
                                             && locked[unpack_core][unpack_half])));

  // ---------------------------------------------------------------------------
  // Reachability of the cases the properties are about
  // ---------------------------------------------------------------------------

  c_tokens_held  : cover property (@(posedge clk) rst_n && in_flight == SeqW'(TokenBound));
  c_skip_taken   : cover property (@(posedge clk) rst_n && take && taken.skip);
  c_both_halves  : cover property (@(posedge clk) rst_n && locked[1] == 2'b11);
  c_later_first  : cover property (@(posedge clk) rst_n && in_flight != '0
                                   && pending[oldest_core] == '0
                                   && pending[!oldest_core] == PendingW'(CORE_ENTRIES));
  c_reset_busy   : cover property (@(posedge clk) !first && !rst_n && in_flight != '0);

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------

  // FORMAL_NO_INVARIANTS leaves them out, so that a bounded run shows which
  // property a planted fault breaks
`ifndef FORMAL_NO_INVARIANTS

  // Dispatch: one copy, by the core that is copying, and an order entry for
  // every token not yet taken by the unpacker
  logic [OrderPtrW-1:0] order_read;
  logic [OrderPtrW-1:0] order_write;
  logic [OrderPtrW:0]   order_count;
  logic                 next_valid;

  assign order_read  = u_dispatch.u_order.read_ptr;
  assign order_write = u_dispatch.u_order.write_ptr;
  assign order_count = u_dispatch.u_order.count;
  assign next_valid  = u_deseg.u_order.next_valid;

  i_order_count : assert property (@(posedge clk) !rst_n
                                   || (order_count <= (OrderPtrW+1)'(ORDER_DEPTH)
                                       && (SeqW+1)'(order_count) + (SeqW+1)'(next_valid)
                                          == (SeqW+1)'(in_flight)
                                       && OrderPtrW'(order_write - order_read)
                                          == OrderPtrW'(order_count)));
  i_selected    : assert property (@(posedge clk) !rst_n || !next_valid
                                   || u_deseg.u_order.selected == oldest_core);

  for (genvar k = 0; k < ORDER_DEPTH; k++) begin : g_order_entry
    logic [SeqW-1:0] number;
    dec_order_t      entry;

    assign number = unpacked + SeqW'(next_valid) + SeqW'(k);
    assign entry  = u_dispatch.u_order.storage[OrderPtrW'(order_read + OrderPtrW'(k))];

    i_entry : assert property (@(posedge clk) !rst_n || order_count <= (OrderPtrW+1)'(k)
                               || (entry.core == seq_core[number] && entry.job == seq_job[number]
                                   && entry.cb == seq_cb[number]));
  end

  // Every token not yet taken is held by its core or waits in its core's
  // queue, and a core's tokens are in hand-off order: queued ones first
  for (genvar k = 0; k < Seqs; k++) begin : g_tracked
    logic [SeqW-1:0]   number;
    logic [CORE_W-1:0] core;

    assign number = unpacked + SeqW'(k);
    assign core   = seq_core[number];

    i_tracked : assert property (@(posedge clk) !rst_n || in_flight <= SeqW'(k)
                                 || (phase[core] != Idle && held_seq[core] == number)
                                 || (pending[core] >= 1 && queued_seq[0][core] == number)
                                 || (pending[core] >= 2 && queued_seq[1][core] == number));
  end

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core_state
    logic [SeqW-1:0] held_age;
    logic [SeqW-1:0] first_age;
    logic [SeqW-1:0] second_age;
    logic [1:0]      ro_state;
    logic            fill_half;
    logic [1:0]      halves_busy;
    logic [1:0]      queue_count;
    logic            queue_read;
    logic            queue_write;
    deseg_cb_t       queue_first;
    deseg_cb_t       queue_second;
    logic [1:0]      committed;
    logic            newest_half;

    assign held_age     = held_seq[c] - unpacked;
    assign first_age    = queued_seq[0][c] - unpacked;
    assign second_age   = queued_seq[1][c] - unpacked;
    assign ro_state     = u_deseg.g_core[c].ro_state;
    assign fill_half    = u_deseg.g_core[c].fill_half;
    assign halves_busy  = u_deseg.core_halves_busy[c];
    assign queue_count  = u_deseg.u_order.g_queue[c].u_queue.count;
    assign queue_read   = u_deseg.u_order.g_queue[c].u_queue.read_ptr;
    assign queue_write  = u_deseg.u_order.g_queue[c].u_queue.write_ptr;
    assign queue_first  = u_deseg.u_order.g_queue[c].u_queue.storage[queue_read];
    assign queue_second = u_deseg.u_order.g_queue[c].u_queue.storage[!queue_read];
    assign committed    = 2'(queue_count >= 2'd1 && !queue_first.skip)
                          + 2'(queue_count >= 2'd2 && !queue_second.skip);
    assign newest_half  = (queue_count >= 2'd2 && !queue_second.skip) ? queue_second.half
                        : (queue_count >= 2'd1 && !queue_first.skip) ? queue_first.half
                        : unpack_half;

    // Core and copy
    i_copy      : assert property (@(posedge clk) !rst_n
                                   || (phase[c] == Copy) == (u_dispatch.copy_busy
                                                             && u_dispatch.owner == CORE_W'(c)));
    i_phase     : assert property (@(posedge clk) !rst_n || phase[c] != 2'd3);
    i_readout   : assert property (@(posedge clk) !rst_n
                                   || ((phase[c] == Work || (next_column[c] == '0 && !await_done[c]
                                                            && !columns_sent[c]))
                                       && (!held[c].skip || !columns_sent[c])
                                       && (!await_done[c] || columns_sent[c])
                                       && next_column[c] < 5'(HalfWords)
                                       && (next_column[c] == '0 || !await_done[c])));
    i_ro_state  : assert property (@(posedge clk) !rst_n
                                   || ((ro_state == 2'd1) == (next_column[c] != '0)
                                       && (ro_state >= 2'd2) == await_done[c]));

    // Tokens of the core in hand-off order, none decided while held
    i_held      : assert property (@(posedge clk) !rst_n || phase[c] == Idle
                                   || (held_age < in_flight && seq_core[held_seq[c]] == CORE_W'(c)
                                       && !seq_decided[held_seq[c]]
                                       && seq_job[held_seq[c]] == held[c].job
                                       && seq_cb[held_seq[c]] == held[c].cb
                                       && (pending[c] < 2'd1 || first_age < held_age)
                                       && (pending[c] < 2'd2 || second_age < held_age)));
    i_queued    : assert property (@(posedge clk) !rst_n
                                   || ((pending[c] < 2'd1 || (first_age < in_flight
                                                              && seq_core[queued_seq[0][c]]
                                                                 == CORE_W'(c)))
                                       && (pending[c] < 2'd2 || (first_age < second_age
                                                                 && second_age < in_flight
                                                                 && seq_core[queued_seq[1][c]]
                                                                    == CORE_W'(c)))));

    // Queue contents
    i_queue     : assert property (@(posedge clk) !rst_n
                                   || (queue_count == pending[c] && pending[c] <= 2'd2
                                       && (queue_write ^ queue_read) == queue_count[0]));
    i_first     : assert property (@(posedge clk) !rst_n || queue_count < 2'd1
                                   || (queue_first.job == seq_job[queued_seq[0][c]]
                                       && queue_first.cb == seq_cb[queued_seq[0][c]]
                                       && queue_first.core == CORE_W'(c)
                                       && seq_decided[queued_seq[0][c]]
                                       && queue_first.skip == seq_skip[queued_seq[0][c]]
                                       && (queue_first.skip || locked[c][queue_first.half])));
    i_second    : assert property (@(posedge clk) !rst_n || queue_count < 2'd2
                                   || (queue_second.job == seq_job[queued_seq[1][c]]
                                       && queue_second.cb == seq_cb[queued_seq[1][c]]
                                       && queue_second.core == CORE_W'(c)
                                       && seq_decided[queued_seq[1][c]]
                                       && queue_second.skip == seq_skip[queued_seq[1][c]]
                                       && (queue_second.skip || locked[c][queue_second.half])
                                       && (queue_first.skip || queue_second.skip
                                           || queue_first.half != queue_second.half)));

    // Halves: one per committed entry not yet unpacked, the next readout's
    // half free while it runs
    i_halves    : assert property (@(posedge clk) !rst_n
                                   || (halves_busy == 2'(locked[c][0]) + 2'(locked[c][1])
                                       && halves_busy == committed
                                                         + 2'(unpacking
                                                              && unpack_core == CORE_W'(c))));
    i_unpacking : assert property (@(posedge clk) !rst_n || !unpacking
                                   || unpack_core != CORE_W'(c)
                                   || ((queue_count < 2'd1 || queue_first.skip
                                        || queue_first.half != unpack_half)
                                       && (queue_count < 2'd2 || queue_second.skip
                                           || queue_second.half != unpack_half)));
    i_fill_free : assert property (@(posedge clk) !rst_n
                                   || (halves_busy == 2'd2 && next_column[c] == '0
                                       && !await_done[c])
                                   || !locked[c][fill_half]);
    i_newest    : assert property (@(posedge clk) !rst_n || halves_busy == 2'd0
                                   || newest_half != fill_half);
    i_fill_half : assert property (@(posedge clk) !rst_n
                                   || (next_column[c] == '0 && !await_done[c])
                                   || write_half[c] == fill_half);
  end

  // Unpacker: the CB it unpacks, and never more columns than one half holds
  logic                  unpack_active;
  logic                  unpack_pending;
  logic [           4:0] unpack_column;
  logic [       K_W-1:0] unpack_left;
  logic [      ZC_W-1:0] unpack_zc;
  deseg_cb_t             unpack_cb;
  logic [  ProductW-1:0] unpack_room;

  assign unpack_active  = u_deseg.u_unpack.active;
  assign unpack_pending = u_deseg.u_unpack.read_pending;
  assign unpack_column  = u_deseg.u_unpack.col_index;
  assign unpack_left    = u_deseg.u_unpack.cb_left;
  assign unpack_zc      = u_deseg.u_unpack.zc_q;
  assign unpack_cb      = u_deseg.u_unpack.cb_q;
  assign unpack_room    = (ProductW'(HalfWords) + ProductW'(unpack_pending)
                           - ProductW'(unpack_column)) * ProductW'(unpack_zc);

  i_unpack  : assert property (@(posedge clk) !rst_n
                               || (unpacking == (unpack_active && !unpack_cb.skip)
                                   && (!unpack_active || !unpack_cb.skip
                                       || (unpack_left == '0 && !unpack_pending))
                                   && (!unpacking || (unpack_core == unpack_cb.core
                                                      && unpack_half == unpack_cb.half))));
  i_columns : assert property (@(posedge clk) !rst_n || !unpacking
                               || (unpack_zc != '0 && unpack_column >= 5'd1
                                   && unpack_column <= 5'(HalfWords)
                                   && ProductW'(unpack_left) <= unpack_room));
`endif

endmodule
