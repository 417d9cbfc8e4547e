// =============================================================================
// alm_uci_map_sva.sv : tag order, count and class checks for the UCI map
// =============================================================================

module alm_uci_map_sva
  import alm_pkg::*;
#(
    parameter int STEPS = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
          alm_slot_if.reader                           slots,
    input job_tag_t                                    walk_job,
    input logic                                        accept,
    input uci_param_t                                  entry,
    input logic                                        plan_push,
    input logic                                        plan_ready,
    input logic                                        tag_push,
    input logic                                        tag_ready,
    input logic              [STEPS-1:0]               div_start,
    input logic              [STEPS-1:0]               div_busy,
    input logic              [STEPS-1:0][SYM_RE_W-1:0] div_dividend,
    input logic              [STEPS-1:0][SYM_RE_W-1:0] div_divisor,
    input logic                                        out_valid,
    input logic                                        out_ready,
    input uci_tag_t                                    out_data
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  localparam int CountW = NRE_W + 2;

  // Expected beats of a job, by class, taken when the map accepts it
  typedef struct packed {
    job_tag_t          job;
    logic [3:0]        qm;
    logic              two_beats;
    ack_mode_t         ack_mode;
    uci_kind_t         ack_kind;
    uci_kind_t         csi1_kind;
    uci_kind_t         csi2_kind;
    logic [CountW-1:0] beats;
    logic [CountW-1:0] sch;
    logic [CountW-1:0] ack;
    logic [CountW-1:0] csi1;
    logic [CountW-1:0] csi2;
    logic [CountW-1:0] punct;
  } expect_t;

  function automatic logic [CountW-1:0] beats_of(logic [CountW-1:0] res, logic two_beats);
    return two_beats ? res << 1 : res;
  endfunction

  expect_t                accepted;
  expect_t                queue         [JOB_SLOTS];
  logic      [SLOT_W-1:0] queue_head;
  logic      [SLOT_W-1:0] queue_tail;
  logic      [  SLOT_W:0] queue_count;
  expect_t                head;
  logic                   out_take;
  logic                   queued;
  logic      [CountW-1:0] seen_beats;
  logic      [CountW-1:0] seen_sch;
  logic      [CountW-1:0] seen_ack;
  logic      [CountW-1:0] seen_csi1;
  logic      [CountW-1:0] seen_csi2;
  logic      [CountW-1:0] seen_punct;
  logic      [       1:0] seen_sch_last;
  logic      [CountW-1:0] beats_now;
  logic      [CountW-1:0] sch_now;
  logic      [CountW-1:0] ack_now;
  logic      [CountW-1:0] csi1_now;
  logic      [CountW-1:0] csi2_now;
  logic      [CountW-1:0] punct_now;
  logic      [       1:0] sch_last_now;
  uci_tag_t               first_beat;
  logic                   in_second;
  uci_kind_t              kind_expected;

  assign queued   = accept && !entry.reject;
  assign out_take = out_valid && out_ready;
  assign head     = queue[queue_head];

  always_comb begin
    accepted.job       = walk_job;
    accepted.qm        = entry.qm;
    accepted.two_beats = entry.layers_minus_1[1];
    accepted.ack_mode  = entry.uci_en ? entry.ack_mode : ACK_MODE_NONE;
    accepted.ack_kind  = entry.ack_kind;
    accepted.csi1_kind = entry.csi1_kind;
    accepted.csi2_kind = entry.csi2_kind;
    accepted.beats     = beats_of(CountW'(entry.n_re), accepted.two_beats);
    accepted.sch       = beats_of(CountW'(entry.n_re_sch), accepted.two_beats);
    accepted.ack       = '0;
    accepted.csi1      = '0;
    accepted.csi2      = '0;
    accepted.punct     = '0;
    if (entry.uci_en) begin
      accepted.csi1 =
          beats_of(CountW'(entry.hop[0].q_b) + CountW'(entry.hop[1].q_b), accepted.two_beats);
      accepted.csi2 =
          beats_of(CountW'(entry.hop[0].q_c) + CountW'(entry.hop[1].q_c), accepted.two_beats);
      if (entry.ack_mode == ACK_MODE_FULL) begin
        accepted.ack =
            beats_of(CountW'(entry.hop[0].q_a) + CountW'(entry.hop[1].q_a), accepted.two_beats);
      end
      if (entry.ack_mode == ACK_MODE_RESERVED) begin
        accepted.punct =
            beats_of(CountW'(entry.hop[0].q_d) + CountW'(entry.hop[1].q_d), accepted.two_beats);
      end
    end else begin
      accepted.sch = accepted.beats;
    end
  end

  // Jobs accepted and not yet ended at the output, in job order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (queued) begin
        queue[queue_tail] <= accepted;
        queue_tail        <= queue_tail + 1'b1;
      end
      if (out_take && out_data.last) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (SLOT_W + 1)'(queued) - (SLOT_W + 1)'(out_take && out_data.last);
    end
  end

  // Counts of the open job up to and including the beat at the output
  always_comb begin
    beats_now    = seen_beats + 1'b1;
    sch_now      = seen_sch + CountW'(out_data.cls == UCI_CLASS_SCH);
    ack_now      = seen_ack + CountW'(out_data.cls == UCI_CLASS_ACK);
    csi1_now     = seen_csi1 + CountW'(out_data.cls == UCI_CLASS_CSI1);
    csi2_now     = seen_csi2 + CountW'(out_data.cls == UCI_CLASS_CSI2);
    punct_now    = seen_punct + CountW'(out_data.punct);
    sch_last_now = seen_sch_last + 2'(out_data.sch_last);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_beats    <= '0;
      seen_sch      <= '0;
      seen_ack      <= '0;
      seen_csi1     <= '0;
      seen_csi2     <= '0;
      seen_punct    <= '0;
      seen_sch_last <= '0;
      in_second     <= 1'b0;
    end else if (out_take) begin
      if (out_data.last) begin
        seen_beats    <= '0;
        seen_sch      <= '0;
        seen_ack      <= '0;
        seen_csi1     <= '0;
        seen_csi2     <= '0;
        seen_punct    <= '0;
        seen_sch_last <= '0;
        in_second     <= 1'b0;
      end else begin
        seen_beats    <= beats_now;
        seen_sch      <= sch_now;
        seen_ack      <= ack_now;
        seen_csi1     <= csi1_now;
        seen_csi2     <= csi2_now;
        seen_punct    <= punct_now;
        seen_sch_last <= (sch_last_now == 2'd3) ? 2'd2 : sch_last_now;
        in_second     <= head.two_beats && !in_second;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      first_beat <= out_data;
    end
  end

  always_comb begin
    unique case (out_data.cls)
      UCI_CLASS_ACK:  kind_expected = head.ack_kind;
      UCI_CLASS_CSI1: kind_expected = head.csi1_kind;
      UCI_CLASS_CSI2: kind_expected = head.csi2_kind;
      default:        kind_expected = UCI_KIND_NONE;
    endcase
    if (out_data.punct) begin
      kind_expected = head.ack_kind;
    end
  end

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Handshakes and FIFOs
  // ---------------------------------------------------------------------------

  a_out_stable    : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_reset_quiet   : assert property (disable iff (1'b0) reset_taken && !rst_n |=> !out_valid);
  a_plan_room     : assert property (plan_push |-> plan_ready);
  a_tag_room      : assert property (tag_push |-> tag_ready);

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  a_accept_live   : assert property (accept |-> tag_live(walk_job, slots.ready, slots.lap));
  a_queue_room    : assert property (queued |-> (queue_count != (SLOT_W + 1)'(JOB_SLOTS))
                                                || (out_take && out_data.last));
  a_out_queued    : assert property (out_valid |-> queue_count != '0);
  a_job_order     : assert property (out_valid |-> out_data.job == head.job);
  a_qm            : assert property (out_valid |-> out_data.qm == head.qm);
  a_kind          : assert property (out_valid |-> out_data.kind == kind_expected);
  a_punct_reserved: assert property (out_valid && out_data.punct
                                     |-> (head.ack_mode == ACK_MODE_RESERVED)
                                         && ((out_data.cls == UCI_CLASS_SCH)
                                             || (out_data.cls == UCI_CLASS_CSI2)));
  a_ack_full      : assert property (out_valid && (out_data.cls == UCI_CLASS_ACK)
                                     |-> head.ack_mode == ACK_MODE_FULL);

  // Both beats of an RE carry one class
  a_beat_pair     : assert property (out_take && in_second
                                     |-> (out_data.cls == first_beat.cls)
                                         && (out_data.punct == first_beat.punct)
                                         && (out_data.kind == first_beat.kind));
  a_pair_flags    : assert property (out_valid && !in_second && head.two_beats
                                     |-> !out_data.last && !out_data.sch_last);

  // ---------------------------------------------------------------------------
  // Counts per job
  // ---------------------------------------------------------------------------

  a_beats_bound   : assert property (out_valid |-> beats_now <= head.beats);
  a_last_count    : assert property (out_valid |-> out_data.last == (beats_now == head.beats));
  a_sch_count     : assert property (out_take && out_data.last |-> sch_now == head.sch);
  a_ack_count     : assert property (out_take && out_data.last |-> ack_now == head.ack);
  a_csi1_count    : assert property (out_take && out_data.last |-> csi1_now == head.csi1);
  a_csi2_count    : assert property (out_take && out_data.last |-> csi2_now == head.csi2);
  a_punct_count   : assert property (out_take && out_data.last |-> punct_now == head.punct);
  a_sch_last_once : assert property (out_take && out_data.last |-> sch_last_now == 2'd1);
  a_sch_last_cls  : assert property (out_valid && out_data.sch_last |-> out_data.cls == UCI_CLASS_SCH);
  a_sch_after     : assert property (out_valid && (seen_sch_last != '0)
                                     |-> out_data.cls != UCI_CLASS_SCH);

  c_two_jobs      : cover property (queue_count == (SLOT_W + 1)'(2));
  c_punct_csi2    : cover property (out_take && out_data.punct && (out_data.cls == UCI_CLASS_CSI2));
  c_stall         : cover property (out_valid && !out_ready);

  // ---------------------------------------------------------------------------
  // Divisions
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < STEPS; s++) begin : g_div
    a_div_idle    : assert property (div_start[s] |-> !div_busy[s]);
    a_div_inside  : assert property (div_start[s] |-> (div_divisor[s] != '0)
                                                      && (div_divisor[s] < div_dividend[s]));
    c_div         : cover property (div_start[s]);
  end

  c_four_divs     : cover property (div_busy == '1);

  // verilog_format: on

endmodule
