// =============================================================================
// alm_tp_deprecode_tb.sv : transform deprecoder with flat ports for cocotb
// =============================================================================

// The testbench stands in for job control and the layer demapper. It loads
// the deprecoder's fields into the job-slot table one slot at a time, and
// the table answers the unit's slot read port.
module alm_tp_deprecode_tb
  import alm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 slot_write,
    input  logic [   SLOT_W-1:0] slot_index,
    input  logic                 slot_tp_en,
    input  logic [TP_SIZE_W-1:0] slot_tp_size,
    input  logic [ TP_MRB_W-1:0] slot_tp_mrb,
    input  logic                 in_valid,
    output logic                 in_ready,
    input  logic [    SEQ_W-1:0] in_job,
    input  logic [          1:0] in_count,
    input  logic [ SAMPLE_W-1:0] in_sample_i0,
    input  logic [ SAMPLE_W-1:0] in_sample_i1,
    input  logic [ SAMPLE_W-1:0] in_sample_q0,
    input  logic [ SAMPLE_W-1:0] in_sample_q1,
    input  logic [  SCALE_W-1:0] in_scale0,
    input  logic [  SCALE_W-1:0] in_scale1,
    input  logic                 in_pad,
    input  logic                 in_last,
    output logic                 out_valid,
    input  logic                 out_ready,
    output logic [    SEQ_W-1:0] out_job,
    output logic [          1:0] out_count,
    output logic [ SAMPLE_W-1:0] out_sample_i0,
    output logic [ SAMPLE_W-1:0] out_sample_i1,
    output logic [ SAMPLE_W-1:0] out_sample_q0,
    output logic [ SAMPLE_W-1:0] out_sample_q1,
    output logic [  SCALE_W-1:0] out_scale0,
    output logic [  SCALE_W-1:0] out_scale1,
    output logic                 out_pad,
    output logic                 out_last,
    output logic                 flag_valid,
    output logic [    SEQ_W-1:0] flag_job,
    output logic [ STATUS_W-1:0] flag_flags
);

  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_slot_rd_if #(.T(tp_slot_t)) tp_rd ();
  alm_flag_if flag ();
  alm_stream_if #(
      .T(sym_beat_t)
  ) sym_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(sym_beat_t)
  ) sym_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  job_param_t slot_param;

  always_comb begin
    slot_param         = '0;
    slot_param.tp_en   = slot_tp_en;
    slot_param.tp_mrb  = slot_tp_mrb;
    slot_param.tp_size = slot_tp_size;
  end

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
      .ready      ('1),
      .lap        ('0),
      .abort      ('0),
      .wb_done    ('0),
      .slots      (slots),
      .slot_view  (slot_view)
  );

  assign tp_rd.fields = tp_slot(slot_view.param[tp_rd.slot]);

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  alm_tp_deprecode u_tp_deprecode (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_rd  (tp_rd),
      .slot_view(slot_view),
      .sym_in   (sym_in),
      .sym_out  (sym_out),
      .flag     (flag)
  );

  // ---------------------------------------------------------------------------
  // Flat ports
  // ---------------------------------------------------------------------------

  assign sym_in.valid            = in_valid;
  assign in_ready                = sym_in.ready;
  assign sym_in.data.job         = in_job;
  assign sym_in.data.count       = in_count;
  assign sym_in.data.sample_i[0] = in_sample_i0;
  assign sym_in.data.sample_i[1] = in_sample_i1;
  assign sym_in.data.sample_q[0] = in_sample_q0;
  assign sym_in.data.sample_q[1] = in_sample_q1;
  assign sym_in.data.scale[0]    = in_scale0;
  assign sym_in.data.scale[1]    = in_scale1;
  assign sym_in.data.pad         = in_pad;
  assign sym_in.data.last        = in_last;

  assign out_valid               = sym_out.valid;
  assign sym_out.ready           = out_ready;
  assign out_job                 = sym_out.data.job;
  assign out_count               = sym_out.data.count;
  assign out_sample_i0           = sym_out.data.sample_i[0];
  assign out_sample_i1           = sym_out.data.sample_i[1];
  assign out_sample_q0           = sym_out.data.sample_q[0];
  assign out_sample_q1           = sym_out.data.sample_q[1];
  assign out_scale0              = sym_out.data.scale[0];
  assign out_scale1              = sym_out.data.scale[1];
  assign out_pad                 = sym_out.data.pad;
  assign out_last                = sym_out.data.last;

  assign flag_valid              = flag.valid;
  assign flag_job                = flag.job;
  assign flag_flags              = flag.flags;

endmodule
