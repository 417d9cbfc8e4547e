// =============================================================================
// alm_descrambler_tb.sv : descrambler alone with flat ports for cocotb
// =============================================================================

// The testbench owns the job-slot table as in the front-end wrapper and drives
// LLR beats straight into the descrambler. The ports are listed in the
// following table.
//
//   Port          Dir  Width        Meaning
//   ------------  ---  -----------  ------------------------------------------
//   clk           in   1            clock
//   rst_n         in   1            synchronous reset, active low
//   slot_write    in   1            load slot_param into slot slot_index
//   slot_index    in   3            slot written
//   slot_param    in   JOB_PARAM_W  packed job_param_t, first field on top
//   slot_ready    in   8            per slot: job set up
//   slot_lap      in   8            per slot: lap bit (job tag bit 3)
//   slot_abort    in   8            per slot: abort mark (unused by this unit)
//   in_valid      in   1            input beat valid
//   in_ready      out  1            input beat ready
//   in_job        in   4            job tag
//   in_symbols    in   2            symbols in the beat, 1 or 2
//   in_count      in   5            LLRs in the beat, Qm per symbol
//   in_llr        in   128          LLR n of the beat in bits 8n+7 : 8n
//   in_last       in   1            last beat of the job
//   tag_valid     in   1            tag valid, one tag per input beat
//   tag_ready     out  1            tag ready
//   tag_job       in   4            tag fields of uci_tag_t
//   tag_cls       in   2
//   tag_punct     in   1
//   tag_kind      in   2
//   tag_qm        in   4
//   tag_sch_last  in   1
//   tag_last      in   1
//   out_valid     out  1            output beat valid
//   out_ready     in   1            output beat ready
//   out_job       out  4            job tag
//   out_count     out  5            LLRs in the beat
//   out_llr       out  128          descrambled LLRs, same lane order
//   out_last      out  1            last beat of the job
//   out_symbols   out  2            symbols in the beat
//   out_tag_*     out               the beat's tag, fields as tag_*
//
// A job's beats are the codeword LLRs from bit 0 in order, every beat of the
// job with the same count. Jobs must arrive in tag order, and a tag whose slot
// has param_err or no_record set must be left out, as the layer demapper
// does. JOB_PARAM_W is $bits(alm_pkg::job_param_t).
module alm_descrambler_tb
  import alm_pkg::*;
#(
    localparam int JOB_PARAM_W = $bits(job_param_t)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     slot_write,
    input  logic [       SLOT_W-1:0] slot_index,
    input  logic [  JOB_PARAM_W-1:0] slot_param,
    input  logic [    JOB_SLOTS-1:0] slot_ready,
    input  logic [    JOB_SLOTS-1:0] slot_lap,
    input  logic [    JOB_SLOTS-1:0] slot_abort,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  logic [        SEQ_W-1:0] in_job,
    input  logic [              1:0] in_symbols,
    input  logic [     FE_CNT_W-1:0] in_count,
    input  logic [FE_LLRS*LLR_W-1:0] in_llr,
    input  logic                     in_last,
    input  logic                     tag_valid,
    output logic                     tag_ready,
    input  logic [        SEQ_W-1:0] tag_job,
    input  logic [              1:0] tag_cls,
    input  logic                     tag_punct,
    input  logic [              1:0] tag_kind,
    input  logic [              3:0] tag_qm,
    input  logic                     tag_sch_last,
    input  logic                     tag_last,
    output logic                     out_valid,
    input  logic                     out_ready,
    output logic [        SEQ_W-1:0] out_job,
    output logic [     FE_CNT_W-1:0] out_count,
    output logic [FE_LLRS*LLR_W-1:0] out_llr,
    output logic                     out_last,
    output logic [              1:0] out_symbols,
    output logic [        SEQ_W-1:0] out_tag_job,
    output logic [              1:0] out_tag_cls,
    output logic                     out_tag_punct,
    output logic [              1:0] out_tag_kind,
    output logic [              3:0] out_tag_qm,
    output logic                     out_tag_sch_last,
    output logic                     out_tag_last
);

  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_slot_rd_if #(.T(descrambler_slot_t)) descrambler_rd ();
  alm_stream_if #(
      .T(llr_beat_t)
  ) llr_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(uci_tag_t)
  ) tag_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(llr_tag_beat_t)
  ) llr_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  alm_tb_slot_table #(
      .STATUS(1'b0)
  ) u_slot_table (
      .clk        (clk),
      .param_we   (slot_write),
      .param_slot (slot_index),
      .param_data (slot_param),
      .status_we  (1'b0),
      .status_slot('0),
      .status_data('0),
      .ready      (slot_ready),
      .lap        (slot_lap),
      .abort      (slot_abort),
      .wb_done    ('0),
      .slots      (slots),
      .slot_view  (slot_view)
  );

  // Read ports answered from the table
  assign descrambler_rd.fields = descrambler_slot(slot_view.param[descrambler_rd.slot]);

  // ---------------------------------------------------------------------------
  // Descrambler
  // ---------------------------------------------------------------------------

  assign llr_in.valid          = in_valid;
  assign in_ready              = llr_in.ready;
  assign llr_in.data.job       = in_job;
  assign llr_in.data.symbols   = in_symbols;
  assign llr_in.data.count     = in_count;
  assign llr_in.data.llr       = in_llr;
  assign llr_in.data.last      = in_last;

  assign tag_in.valid          = tag_valid;
  assign tag_ready             = tag_in.ready;
  assign tag_in.data.job       = tag_job;
  assign tag_in.data.cls       = uci_class_t'(tag_cls);
  assign tag_in.data.punct     = tag_punct;
  assign tag_in.data.kind      = uci_kind_t'(tag_kind);
  assign tag_in.data.qm        = tag_qm;
  assign tag_in.data.sch_last  = tag_sch_last;
  assign tag_in.data.last      = tag_last;

  alm_descrambler u_descrambler (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .slot_rd  (descrambler_rd),
      .slot_view(slot_view),
      .llr_in   (llr_in),
      .tag_in   (tag_in),
      .llr_out  (llr_out)
  );

  assign out_valid        = llr_out.valid;
  assign llr_out.ready    = out_ready;
  assign out_job          = llr_out.data.beat.job;
  assign out_count        = llr_out.data.beat.count;
  assign out_llr          = llr_out.data.beat.llr;
  assign out_last         = llr_out.data.beat.last;
  assign out_symbols      = llr_out.data.beat.symbols;
  assign out_tag_job      = llr_out.data.tag.job;
  assign out_tag_cls      = llr_out.data.tag.cls;
  assign out_tag_punct    = llr_out.data.tag.punct;
  assign out_tag_kind     = llr_out.data.tag.kind;
  assign out_tag_qm       = llr_out.data.tag.qm;
  assign out_tag_sch_last = llr_out.data.tag.sch_last;
  assign out_tag_last     = llr_out.data.tag.last;

endmodule
