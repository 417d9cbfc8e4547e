// =============================================================================
// alm_uci_demux_sva.sv : routing and puncture checks of the UCI demultiplexer
// =============================================================================

module alm_uci_demux_sva
  import alm_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          in_valid,
    input logic          in_ready,
    input llr_tag_beat_t in_data,
    input logic          sch_valid,
    input logic          sch_ready,
    input llr_beat_t     sch_data,
    input logic          uci_valid,
    input logic          uci_ready,
    input uci_beat_t     uci_data,
    input logic          sch_room,
    input logic          uci_room,
    input logic          sch_push,
    input logic          uci_push,
    input llr_beat_t     sch_beat,
    input uci_beat_t     uci_beat
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  uci_tag_t  tag;
  llr_beat_t beat;
  logic      take;
  logic      punct_sch;
  logic      punct_csi2;
  logic      sch_closed;
  job_tag_t  open_job;

  assign tag        = in_data.tag;
  assign beat       = in_data.beat;
  assign take       = in_valid && in_ready;
  assign punct_sch  = tag.punct && (tag.cls == UCI_CLASS_SCH);
  assign punct_csi2 = tag.punct && (tag.cls == UCI_CLASS_CSI2);

  // Whether the open job has sent its last UL-SCH beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sch_closed <= 1'b0;
      open_job   <= '0;
    end else if (take) begin
      sch_closed <= !tag.last && (sch_closed || (sch_push && tag.sch_last));
      open_job   <= tag.job;
    end
  end

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_in_stable     : assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));
  a_sch_stable    : assert property (sch_valid && !sch_ready |=> sch_valid && $stable(sch_data));
  a_uci_stable    : assert property (uci_valid && !uci_ready |=> uci_valid && $stable(uci_data));
  a_reset_quiet   : assert property (disable iff (1'b0) reset_settled |-> !in_ready);
  a_reset_empty   : assert property (disable iff (1'b0) reset_settled |-> !sch_valid && !uci_valid);

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  a_tag_job       : assert property (in_valid |-> (tag.job == beat.job) && (tag.last == beat.last));
  a_punct_class   : assert property (in_valid && tag.punct |-> punct_sch || punct_csi2);
  a_sch_last_sch  : assert property (in_valid && tag.sch_last |-> tag.cls == UCI_CLASS_SCH);
  a_sch_once      : assert property (sch_push |-> !sch_closed || (tag.job != open_job));
  a_sch_ends_job  : assert property (take && tag.last
                                     |-> sch_closed || (sch_push && tag.sch_last));

  // ---------------------------------------------------------------------------
  // Routes
  // ---------------------------------------------------------------------------

  a_sch_route     : assert property (sch_push |-> in_valid && (tag.cls == UCI_CLASS_SCH));
  a_uci_route     : assert property (uci_push |-> in_valid
                                                  && ((tag.cls != UCI_CLASS_SCH) || tag.punct));
  a_plain_sch     : assert property (take && (tag.cls == UCI_CLASS_SCH) && !tag.punct
                                     |-> sch_push && !uci_push);
  a_plain_uci     : assert property (take && (tag.cls != UCI_CLASS_SCH) && !tag.punct
                                     |-> uci_push && !sch_push);
  a_sch_beat      : assert property (sch_push |-> (sch_beat.job == beat.job)
                                                  && (sch_beat.symbols == beat.symbols)
                                                  && (sch_beat.count == beat.count)
                                                  && (sch_beat.last == tag.sch_last)
                                                  && (sch_beat.llr == (tag.punct ? '0 : beat.llr)));
  a_uci_beat      : assert property (uci_push
                                     |-> (uci_beat.job == beat.job) && (uci_beat.count == beat.count)
                                         && (uci_beat.llr == beat.llr)
                                         && (uci_beat.punct == punct_csi2)
                                         && (uci_beat.cls == (punct_sch ? UCI_CLASS_ACK : tag.cls)));
  a_uci_count     : assert property (uci_valid |-> (uci_data.count != '0)
                                                   && (uci_data.count <= FE_CNT_W'(FE_LLRS))
                                                   && (uci_data.cls != UCI_CLASS_SCH));
  a_uci_punct     : assert property (uci_valid && uci_data.punct |-> uci_data.cls == UCI_CLASS_CSI2);

  // ---------------------------------------------------------------------------
  // Puncturing
  // ---------------------------------------------------------------------------

  a_punct_sch     : assert property (take && punct_sch |-> sch_push && uci_push);
  a_punct_csi2    : assert property (take && punct_csi2 |-> uci_push && !sch_push);

  // ---------------------------------------------------------------------------
  // Rate
  // ---------------------------------------------------------------------------

  // With room on both sides every beat moves in one cycle, a punctured CSI
  // part 2 beat included
  a_no_stall      : assert property (in_valid && sch_room && uci_room |-> in_ready);

  c_punct_sch     : cover property (take && punct_sch);
  c_punct_csi2    : cover property (take && punct_csi2);
  c_back_to_back  : cover property (take && tag.last ##1 take);
  c_sch_blocked   : cover property (in_valid && (tag.cls == UCI_CLASS_SCH) && !sch_room && uci_room);
  c_both_full     : cover property (sch_valid && !sch_ready && uci_valid && !uci_ready);

  // verilog_format: on

endmodule
