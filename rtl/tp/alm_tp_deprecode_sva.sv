// =============================================================================
// alm_tp_deprecode_sva.sv : order, count and role checks for the deprecoder
// =============================================================================

module alm_tp_deprecode_sva
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_table_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
          alm_slot_view_if.monitor                 slot_view,
    input logic                                    in_valid,
    input logic                                    in_ready,
    input sym_beat_t                               in_data,
    input logic                                    out_valid,
    input logic                                    out_ready,
    input sym_beat_t                               out_data,
    input logic                                    flag_valid,
    input job_tag_t                                flag_job,
    input status_t                                 flag_flags,
    input tp_buffer_state_t                        state           [TP_BUFS],
    input logic                                    claim,
    input logic                    [ TP_BUF_W-1:0] claim_buffer,
    input logic                                    write_valid,
    input logic                    [ TP_BUF_W-1:0] write_buffer,
    input logic                                    close,
    input logic                    [TP_SIZE_W-1:0] close_size,
    input logic                                    engine_start,
    input logic                                    engine_busy,
    input logic                                    engine_done,
    input logic                    [ TP_BANKS-1:0] engine_rd_en,
    input logic                    [ TP_BANKS-1:0] engine_wr_en,
    input logic                                    out_claim,
    input logic                    [ TP_BUF_W-1:0] ready_buffer,
    input tp_size_fields_t                         ready_fields,
    input logic                                    out_release,
    input logic                    [ TP_BUF_W-1:0] release_buffer,
    input logic                                    read_valid,
    input logic                    [ TP_BUF_W-1:0] read_buffer,
    input logic                                    fifo_push,
    input logic                                    fifo_in_ready,
    input logic                                    bypass_full,
    input logic                                    tp_idle,
    input logic                                    symbol_end,
    input logic                                    input_open,
    input logic                    [ TP_BUF_W-1:0] input_buffer,
    input logic                    [ TP_BUF_W-1:0] transform_buffer,
    input logic                                    output_active,
    input logic                    [ TP_BUF_W-1:0] output_buffer
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  localparam int Tags = 2 ** SEQ_W;

  logic     in_take;
  logic     out_take;
  logic     in_tp;
  logic     out_tp;
  job_tag_t in_job;
  job_tag_t out_job;

  assign in_take  = in_valid && in_ready;
  assign out_take = out_valid && out_ready;
  assign in_job   = in_data.job;
  assign out_job  = out_data.job;
  assign in_tp    = slot_view.param[tag_slot(in_job)].tp_en;

  // A sample of the FIFO leaves whenever no bypass beat is held
  assign out_tp   = !bypass_full;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_out_held:
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("sym_out changed while stalled");

  a_in_held :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data))
  else $error("sym_in changed while stalled");

  a_tp_one_symbol :
  assert property (in_valid && in_tp |-> in_data.count == 2'd1)
  else $error("transform-precoded beat with more than one symbol");

  // A transform-precoded job's packet ends with a whole symbol, because the
  // layer demapper pads a short one
  a_last_whole_symbol :
  assert property (in_take && in_tp && in_data.last |-> symbol_end)
  else $error("job %0h ends inside a symbol", in_job);

  a_reset_quiet :
  assert property (disable iff (1'b0) reset_settled |-> !in_ready && !out_valid && !flag_valid)
  else $error("deprecoder port active in reset");

  a_fifo_room :
  assert property (fifo_push |-> fifo_in_ready)
  else $error("output FIFO overrun");

  // ===========================================================================
  // Roles
  // ===========================================================================

  function automatic int role_count(tp_buffer_state_t states[TP_BUFS], tp_buffer_state_t role);
    int count;
    count = 0;
    for (int buffer = 0; buffer < TP_BUFS; buffer++) begin
      count += int'(states[buffer] == role);
    end
    return count;
  endfunction

  a_one_transform :
  assert property (role_count(state, TP_BUF_TRANSFORM) <= 1)
  else $error("two buffers in TRANSFORM");

  a_engine_role :
  assert property (engine_busy || (|engine_rd_en) || (|engine_wr_en) |-> role_count(
      state, TP_BUF_TRANSFORM
  ) == 1)
  else $error("engine active with no buffer in TRANSFORM");

  a_start_idle :
  assert property (engine_start |-> !engine_busy)
  else $error("engine started while busy");

  a_write_role :
  assert property (write_valid |-> state[write_buffer] == TP_BUF_INPUT)
  else $error("input write to buffer %0d outside INPUT", write_buffer);

  a_read_role :
  assert property (read_valid |-> state[read_buffer] == TP_BUF_OUTPUT)
  else $error("output read of buffer %0d outside OUTPUT", read_buffer);

  a_claim_free :
  assert property (claim |-> state[claim_buffer] == TP_BUF_FREE)
  else $error("input claimed a buffer that is not free");

  a_out_claim_ready :
  assert property (out_claim |-> state[ready_buffer] == TP_BUF_READY
                   || (state[ready_buffer] == TP_BUF_TRANSFORM && engine_done))
  else $error("output claimed a buffer that is not transformed");

  // The engine is started in the cycle of the symbol's last write, which
  // needs its first read at least a cycle later
  a_start_no_read :
  assert property (engine_start |-> !(|engine_rd_en))
  else $error("engine read in its start cycle");

  a_release_output :
  assert property (out_release |-> state[release_buffer] == TP_BUF_OUTPUT)
  else $error("output released a buffer it does not hold");

  a_done_transform :
  assert property (engine_done |-> role_count(state, TP_BUF_TRANSFORM) == 1)
  else $error("engine done with no buffer in TRANSFORM");

  // Samples owed for the transform-precoded REs taken so far, counted at the
  // ports alone, so that the bypass rule is checked apart from tp_idle
  logic [15:0] samples_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples_owed <= '0;
    end else begin
      samples_owed <= samples_owed + 16'(in_take && in_tp) - 16'(out_take && out_tp);
    end
  end

  a_bypass_alone :
  assert property (in_take && !in_tp |-> samples_owed == '0)
  else $error("bypass beat taken with %0d transform-precoded samples in the unit", samples_owed);

  a_idle_owes_none :
  assert property (tp_idle |-> samples_owed == '0)
  else $error("bypass open with %0d transform-precoded samples in the unit", samples_owed);

  // Each side works only on a buffer in its own role, which keeps the three
  // sides on different buffers
  a_input_buffer :
  assert property (input_open |-> state[input_buffer] == TP_BUF_INPUT)
  else $error("input writing a symbol into buffer %0d outside INPUT", input_buffer);

  a_engine_buffer :
  assert property (engine_busy |-> state[transform_buffer] == TP_BUF_TRANSFORM)
  else $error("engine busy on buffer %0d outside TRANSFORM", transform_buffer);

  a_output_buffer :
  assert property (output_active |-> state[output_buffer] == TP_BUF_OUTPUT)
  else $error("output reading a symbol from buffer %0d outside OUTPUT", output_buffer);

  // ===========================================================================
  // Symbols in order, whole and once
  // ===========================================================================

  // Every buffer gets a symbol number when the input claims it, and the
  // output must take the numbers in turn
  logic [15:0] claim_number;
  logic [15:0] output_number;
  logic [15:0] buffer_number[TP_BUFS];
  logic [TP_MSC_W:0] buffer_writes[TP_BUFS];
  logic [TP_MSC_W:0] buffer_reads[TP_BUFS];
  logic [TP_MSC_W-1:0] read_size[TP_BUFS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_number  <= '0;
      output_number <= '0;
    end else begin
      if (claim) begin
        claim_number                <= claim_number + 1'b1;
        buffer_number[claim_buffer] <= claim_number;
        buffer_writes[claim_buffer] <= '0;
      end
      if (write_valid) begin
        buffer_writes[write_buffer] <= buffer_writes[write_buffer] + 1'b1;
      end
      if (out_claim) begin
        output_number              <= output_number + 1'b1;
        buffer_reads[ready_buffer] <= '0;
        read_size[ready_buffer]    <= ready_fields.msc;
      end
      if (read_valid) begin
        buffer_reads[read_buffer] <= buffer_reads[read_buffer] + 1'b1;
      end
    end
  end

  a_output_order :
  assert property (out_claim |-> buffer_number[ready_buffer] == output_number)
  else
    $error("symbol %0d read out of turn, %0d expected", buffer_number[ready_buffer], output_number);

  a_symbol_written :
  assert property (
    close |-> buffer_writes[write_buffer] + 1'b1 == (TP_MSC_W + 1)'(TP_SIZE_MSC[close_size]))
  else $error("symbol closed after %0d writes", buffer_writes[write_buffer] + 1'b1);

  a_symbol_read :
  assert property (
    out_release |-> buffer_reads[release_buffer] + 1'b1
                    == (TP_MSC_W + 1)'(read_size[release_buffer]))
  else $error("symbol released after %0d reads", buffer_reads[release_buffer] + 1'b1);

  // ===========================================================================
  // Symbols at the ports
  // ===========================================================================

  // Every symbol is queued as its last RE enters, and its M_sc samples must
  // leave in turn with its job, pad mark, scale and last flag
  localparam int Symbols = 8;
  localparam int SymbolW = $clog2(Symbols);

  typedef struct packed {
    job_tag_t            job;
    logic [TP_MSC_W-1:0] last_i;
    logic [SCALE_W-1:0]  scale;
    logic                pad;
    logic                last;
  } symbol_t;

  symbol_t                symbols      [Symbols];
  logic    [ SymbolW-1:0] symbol_head;
  logic    [   SymbolW:0] symbol_fill;
  logic    [TP_MSC_W-1:0] in_position;
  logic    [TP_MSC_W-1:0] in_last_i;
  logic                   in_pad;
  logic    [TP_MSC_W-1:0] out_position;
  logic                   out_tp_job;
  logic                   symbol_in;
  logic                   symbol_out;
  symbol_t                head;

  assign in_last_i  = TP_SIZE_MSC[slot_view.param[tag_slot(in_job)].tp_size] - 1'b1;
  assign out_tp_job = slot_view.param[tag_slot(out_job)].tp_en;
  assign symbol_in  = in_take && in_tp && in_position == in_last_i;
  assign head       = symbols[symbol_head];
  assign symbol_out = out_take && out_tp_job && out_position == head.last_i;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_head  <= '0;
      symbol_fill  <= '0;
      in_position  <= '0;
      in_pad       <= 1'b0;
      out_position <= '0;
    end else begin
      if (in_take && in_tp) begin
        in_position <= symbol_in ? '0 : in_position + 1'b1;
        in_pad      <= !symbol_in && (in_pad || in_data.pad);
      end
      if (symbol_in) begin
        symbols[SymbolW'(symbol_head+symbol_fill)] <= '{
            job: in_job,
            last_i: in_last_i,
            scale: in_data.scale[0],
            pad: in_pad || in_data.pad,
            last: in_data.last
        };
      end
      if (out_take && out_tp_job) begin
        out_position <= symbol_out ? '0 : out_position + 1'b1;
      end
      if (symbol_out) begin
        symbol_head <= symbol_head + 1'b1;
      end
      symbol_fill <= symbol_fill + (SymbolW + 1)'(symbol_in) - (SymbolW + 1)'(symbol_out);
    end
  end

  a_symbol_room :
  assert property (symbol_in |-> symbol_fill < (SymbolW + 1)'(Symbols))
  else $error("more than %0d transform-precoded symbols in the deprecoder", Symbols);

  a_sample_queued :
  assert property (out_take && out_tp_job |-> symbol_fill != '0)
  else $error("sample of job %0h before its symbol was complete", out_job);

  a_sample_symbol :
  assert property (out_take && out_tp_job && symbol_fill != '0 |-> out_job == head.job
                   && out_data.count == 2'd1 && out_data.pad == head.pad
                   && out_data.scale[0] == (head.pad ? '0 : head.scale))
  else $error("sample %0d of job %0h: symbol of job %0h expected", out_position, out_job, head.job);

  a_sample_last :
  assert property (out_take && out_tp_job && symbol_fill != '0 |-> out_data.last
                   == (out_position == head.last_i && head.last))
  else $error("last flag %0b on sample %0d of job %0h", out_data.last, out_position, out_job);

  // ===========================================================================
  // Jobs at the ports
  // ===========================================================================

  // Jobs of both kinds leave in the order they came, each whole before the
  // next one starts
  localparam int JobW = $clog2(Tags);

  job_tag_t            job_order   [Tags];
  logic     [  JobW:0] jobs_queued;
  logic     [JobW-1:0] job_head;
  logic                in_job_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_queued <= '0;
      job_head    <= '0;
      in_job_open <= 1'b0;
    end else begin
      if (in_take && !in_job_open) begin
        job_order[JobW'(job_head+jobs_queued)] <= in_job;
      end
      if (in_take) begin
        in_job_open <= !in_data.last;
      end
      if (out_take && out_data.last) begin
        job_head <= job_head + 1'b1;
      end
      jobs_queued <= jobs_queued + (JobW + 1)'(in_take && !in_job_open)
                   - (JobW + 1)'(out_take && out_data.last);
    end
  end

  a_job_order :
  assert property (out_take |-> jobs_queued != '0 && out_job == job_order[job_head])
  else $error("beat of job %0h out of job order, %0h expected", out_job, job_order[job_head]);

  // ===========================================================================
  // Samples per job, TP_SAT once and in time
  // ===========================================================================

  logic [NRE_W-1:0] job_in   [Tags];
  logic [NRE_W-1:0] job_out  [Tags];
  logic [Tags-1:0]  job_open;
  logic [Tags-1:0]  job_in_done;
  logic [Tags-1:0]  job_out_done;
  logic [Tags-1:0]  job_flagged;

  // A job opens at its first transform-precoded RE and closes with its last
  // sample out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open     <= '0;
      job_in_done  <= '0;
      job_out_done <= '0;
      job_flagged  <= '0;
    end else begin
      if (in_take && in_tp) begin
        if (!job_open[in_job]) begin
          job_open[in_job]     <= 1'b1;
          job_in[in_job]       <= NRE_W'(1);
          job_out[in_job]      <= '0;
          job_out_done[in_job] <= 1'b0;
          job_flagged[in_job]  <= 1'b0;
        end else begin
          job_in[in_job] <= job_in[in_job] + 1'b1;
        end
        job_in_done[in_job] <= in_data.last;
      end
      if (out_take && out_tp) begin
        job_out[out_job] <= job_out[out_job] + 1'b1;
        if (out_data.last) begin
          job_open[out_job]     <= 1'b0;
          job_out_done[out_job] <= 1'b1;
        end
      end
      if (flag_valid) begin
        job_flagged[flag_job] <= 1'b1;
      end
    end
  end

  a_tp_out_open :
  assert property (out_take && out_tp |-> job_open[out_job])
  else $error("sample of job %0h, which has no RE in", out_job);

  a_job_samples :
  assert property (
    out_take && out_tp && out_data.last |-> job_in_done[out_job]
                                           && job_out[out_job] + 1'b1 == job_in[out_job])
  else
    $error(
        "job %0h: %0d samples out for %0d REs in", out_job, job_out[out_job] + 1'b1, job_in[out_job]
    );

  a_flag_once :
  assert property (flag_valid |-> !job_flagged[flag_job])
  else $error("second TP_SAT pulse for job %0h", flag_job);

  a_flag_in_time :
  assert property (flag_valid |-> !job_out_done[flag_job])
  else $error("TP_SAT for job %0h after its last sample", flag_job);

  a_flag_bits :
  assert property (flag_valid |-> flag_flags == (status_t'(1) << FLAG_TP_SAT))
  else $error("deprecoder flag other than TP_SAT");

endmodule
