// =============================================================================
// alm_uci_demux_tb.sv : UCI demultiplexer with flat ports for cocotb
// =============================================================================

// The ports are listed in the following table.
//
//   Port          Dir  Width  Meaning
//   ------------  ---  -----  -------------------------------------------------
//   clk           in   1      clock
//   rst_n         in   1      synchronous reset, active low
//   in_valid      in   1      tagged beat valid
//   in_ready      out  1      tagged beat ready
//   in_tag_*      in          uci_tag_t fields (job, cls, punct, kind, qm,
//                             sch_last, last)
//   in_job        in   4      beat fields of llr_beat_t
//   in_symbols    in   2
//   in_count      in   5
//   in_llr        in   128
//   in_last       in   1
//   sch_valid     out  1      UL-SCH beat valid
//   sch_ready     in   1      UL-SCH beat ready
//   sch_*         out         llr_beat_t fields (job, symbols, count, llr, last)
//   uci_valid     out  1      UCI beat valid
//   uci_ready     in   1      UCI beat ready
//   uci_*         out         uci_beat_t fields (job, cls, punct, count, llr)
module alm_uci_demux_tb
  import alm_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  logic [        SEQ_W-1:0] in_tag_job,
    input  logic [              1:0] in_tag_cls,
    input  logic                     in_tag_punct,
    input  logic [              1:0] in_tag_kind,
    input  logic [              3:0] in_tag_qm,
    input  logic                     in_tag_sch_last,
    input  logic                     in_tag_last,
    input  logic [        SEQ_W-1:0] in_job,
    input  logic [              1:0] in_symbols,
    input  logic [     FE_CNT_W-1:0] in_count,
    input  logic [FE_LLRS*LLR_W-1:0] in_llr,
    input  logic                     in_last,
    output logic                     sch_valid,
    input  logic                     sch_ready,
    output logic [        SEQ_W-1:0] sch_job,
    output logic [              1:0] sch_symbols,
    output logic [     FE_CNT_W-1:0] sch_count,
    output logic [FE_LLRS*LLR_W-1:0] sch_llr,
    output logic                     sch_last,
    output logic                     uci_valid,
    input  logic                     uci_ready,
    output logic [        SEQ_W-1:0] uci_job,
    output logic [              1:0] uci_cls,
    output logic                     uci_punct,
    output logic [     FE_CNT_W-1:0] uci_count,
    output logic [FE_LLRS*LLR_W-1:0] uci_llr
);

  alm_stream_if #(
      .T(llr_tag_beat_t)
  ) llr_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(llr_beat_t)
  ) sch_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(uci_beat_t)
  ) uci_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign llr_in.valid             = in_valid;
  assign in_ready                 = llr_in.ready;
  assign llr_in.data.tag.job      = in_tag_job;
  assign llr_in.data.tag.cls      = uci_class_t'(in_tag_cls);
  assign llr_in.data.tag.punct    = in_tag_punct;
  assign llr_in.data.tag.kind     = uci_kind_t'(in_tag_kind);
  assign llr_in.data.tag.qm       = in_tag_qm;
  assign llr_in.data.tag.sch_last = in_tag_sch_last;
  assign llr_in.data.tag.last     = in_tag_last;
  assign llr_in.data.beat.job     = in_job;
  assign llr_in.data.beat.symbols = in_symbols;
  assign llr_in.data.beat.count   = in_count;
  assign llr_in.data.beat.llr     = in_llr;
  assign llr_in.data.beat.last    = in_last;

  alm_uci_demux u_uci_demux (
      .clk    (clk),
      .rst_n  (rst_n),
      .llr_in (llr_in),
      .sch_out(sch_out),
      .uci_out(uci_out)
  );

  assign sch_valid     = sch_out.valid;
  assign sch_out.ready = sch_ready;
  assign sch_job       = sch_out.data.job;
  assign sch_symbols   = sch_out.data.symbols;
  assign sch_count     = sch_out.data.count;
  assign sch_llr       = sch_out.data.llr;
  assign sch_last      = sch_out.data.last;

  assign uci_valid     = uci_out.valid;
  assign uci_out.ready = uci_ready;
  assign uci_job       = uci_out.data.job;
  assign uci_cls       = uci_out.data.cls;
  assign uci_punct     = uci_out.data.punct;
  assign uci_count     = uci_out.data.count;
  assign uci_llr       = uci_out.data.llr;

endmodule
