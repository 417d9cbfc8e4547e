// =============================================================================
// alm_uci_demux.sv : UL-SCH and UCI split of descrambled beats
// =============================================================================

module alm_uci_demux
  import alm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          alm_stream_if.sink   llr_in,
          alm_stream_if.source sch_out,
          alm_stream_if.source uci_out
);

  // ---------------------------------------------------------------------------
  // Routing
  // ---------------------------------------------------------------------------

  uci_tag_t  tag;
  llr_beat_t beat;
  logic      need_sch;
  logic      need_uci;
  logic      sch_room;
  logic      uci_room;
  logic      open;
  logic      sch_push;
  logic      uci_push;
  llr_beat_t sch_beat;
  uci_beat_t uci_beat;

  assign tag          = llr_in.data.tag;
  assign beat         = llr_in.data.beat;

  // A punctured beat always feeds HARQ-ACK, and its zeros go to its own class
  assign need_sch     = (tag.cls == UCI_CLASS_SCH);
  assign need_uci     = (tag.cls != UCI_CLASS_SCH) || tag.punct;

  assign open         = rst_n && llr_in.valid && (!need_sch || sch_room) && (!need_uci || uci_room);
  assign sch_push     = open && need_sch;
  assign uci_push     = open && need_uci;
  assign llr_in.ready = open;

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------

  always_comb begin
    sch_beat      = beat;
    sch_beat.last = tag.sch_last;
    if (tag.punct) begin
      sch_beat.llr = '0;
    end
  end

  // A punctured UL-SCH beat is a plain HARQ-ACK beat here. A punctured CSI
  // part 2 beat keeps its class, and the writer adds its zeros there.
  always_comb begin
    uci_beat.job   = tag.job;
    uci_beat.cls   = (tag.punct && need_sch) ? UCI_CLASS_ACK : tag.cls;
    uci_beat.punct = tag.punct && !need_sch;
    uci_beat.count = beat.count;
    uci_beat.llr   = beat.llr;
  end

  alm_skid #(
      .WIDTH($bits(llr_beat_t))
  ) u_sch_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sch_push),
      .in_ready (sch_room),
      .in_data  (sch_beat),
      .out_valid(sch_out.valid),
      .out_ready(sch_out.ready),
      .out_data (sch_out.data)
  );

  alm_skid #(
      .WIDTH($bits(uci_beat_t))
  ) u_uci_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (uci_push),
      .in_ready (uci_room),
      .in_data  (uci_beat),
      .out_valid(uci_out.valid),
      .out_ready(uci_out.ready),
      .out_data (uci_out.data)
  );

  // Kind and Qm served the descrambler, and last repeats the beat's own flag
  // verilator lint_off UNUSEDSIGNAL
  logic unused_tag;
  assign unused_tag = ^{tag.kind, tag.qm, tag.last};
  // verilator lint_on UNUSEDSIGNAL

endmodule
