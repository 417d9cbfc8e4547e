// =============================================================================
// alm_tp_wrap_tb.sv : transform deprecoder alone with flat ports
// =============================================================================

// The testbench holds the two slot fields the deprecoder reads. Beat fields
// are flat, lane 1 of each pair in the upper half of the port.
module alm_tp_wrap_tb
  import alm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  slot_write,
    input  logic [    SLOT_W-1:0] slot_index,
    input  logic                  slot_tp_en,
    input  logic [ TP_SIZE_W-1:0] slot_tp_size,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     SEQ_W-1:0] in_job,
    input  logic [           1:0] in_count,
    input  logic [2*SAMPLE_W-1:0] in_sample_i,
    input  logic [2*SAMPLE_W-1:0] in_sample_q,
    input  logic [ 2*SCALE_W-1:0] in_scale,
    input  logic                  in_pad,
    input  logic                  in_last,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     SEQ_W-1:0] out_job,
    output logic [           1:0] out_count,
    output logic [2*SAMPLE_W-1:0] out_sample_i,
    output logic [2*SAMPLE_W-1:0] out_sample_q,
    output logic [ 2*SCALE_W-1:0] out_scale,
    output logic                  out_pad,
    output logic                  out_last,
    output logic                  flag_valid,
    output logic [     SEQ_W-1:0] flag_job,
    output logic [  STATUS_W-1:0] flag_flags
);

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
  // Slot fields
  // ---------------------------------------------------------------------------

  logic                 table_tp_en  [JOB_SLOTS];
  logic [TP_SIZE_W-1:0] table_tp_size[JOB_SLOTS];

  always_ff @(posedge clk) begin
    if (slot_write) begin
      table_tp_en[slot_index]   <= slot_tp_en;
      table_tp_size[slot_index] <= slot_tp_size;
    end
  end

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_view
    always_comb begin
      slot_view.param[s]         = '0;
      slot_view.param[s].tp_en   = table_tp_en[s];
      slot_view.param[s].tp_size = table_tp_size[s];
      slot_view.status[s]        = '0;
    end
  end

  assign tp_rd.fields         = tp_slot(slot_view.param[tp_rd.slot]);

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  assign sym_in.valid         = in_valid;
  assign in_ready             = sym_in.ready;
  assign sym_in.data.job      = in_job;
  assign sym_in.data.count    = in_count;
  assign sym_in.data.sample_i = in_sample_i;
  assign sym_in.data.sample_q = in_sample_q;
  assign sym_in.data.scale    = in_scale;
  assign sym_in.data.pad      = in_pad;
  assign sym_in.data.last     = in_last;

  alm_tp_deprecode u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_rd  (tp_rd),
      .slot_view(slot_view),
      .sym_in   (sym_in),
      .sym_out  (sym_out),
      .flag     (flag)
  );

  assign out_valid     = sym_out.valid;
  assign sym_out.ready = out_ready;
  assign out_job       = sym_out.data.job;
  assign out_count     = sym_out.data.count;
  assign out_sample_i  = sym_out.data.sample_i;
  assign out_sample_q  = sym_out.data.sample_q;
  assign out_scale     = sym_out.data.scale;
  assign out_pad       = sym_out.data.pad;
  assign out_last      = sym_out.data.last;
  assign flag_valid    = flag.valid;
  assign flag_job      = flag.job;
  assign flag_flags    = flag.flags;

endmodule
