// =============================================================================
// alm_crc_deseg_tb.sv : flat test wrapper for CRC and desegmentation
// =============================================================================

// Ports of the wrapper, all sampled on the rising edge of clk:
//
//   Port                  Dir  Width          Use
//   --------------------- ---  -------------  -----------------------------------------
//   clk, rst_n            in   1              clock, synchronous active-low reset
//   param_we              in   1              load param_data into slot param_slot
//   param_slot            in   3              slot index
//   param_data            in   PARAM_BITS     packed alm_pkg::job_param_t
//   status_we             in   1              load status_data into status_slot
//   status_slot           in   3              slot index
//   status_data           in   16             slot status flags
//   slot_ready            in   8              per-slot ready level
//   slot_lap              in   8              per-slot lap bit (tag bit 3)
//   slot_abort            in   8              per-slot abort level
//   slot_wb_done          in   8              per-slot write-back done level
//   coreN_col_valid       in   1              readout column valid of core N (0 or 1)
//   coreN_col_ready       out  1              readout column ready
//   coreN_col_job         in   4              job tag
//   coreN_col_cb          in   8              CB index
//   coreN_col_column      in   5              systematic column, 0 first
//   coreN_col_bits        in   P              hard decisions, bit k of CB in lane k mod Zc
//   coreN_col_last        in   1              last column of the readout
//   coreN_crc_valid       out  1              CB CRC result of the readout
//   coreN_crc_pass        out  1              CB CRC remainder was zero
//   coreN_done_valid      in   1              decision valid
//   coreN_done_ready      out  1              decision ready
//   coreN_done_job        in   4              job tag
//   coreN_done_cb         in   8              CB index
//   coreN_done_skip       in   1              skipped CB, no columns were sent
//   coreN_done_commit     in   1              keep the readout (0 = discard)
//   coreN_done_iterations in   5              iterations used
//   coreN_done_last_cb    in   1              last CB of the job
//   order_valid           in   1              dispatch order entry valid
//   order_ready           out  1              dispatch order entry taken
//   order_core            in   1              core the token was handed to
//   order_job             in   4              job tag
//   order_cb              in   8              CB index
//   cores                 out  4              DEC_CORES of the build
//   payload_valid         out  1              payload beat valid
//   payload_ready         in   1              payload beat ready
//   payload_job           out  4              job tag
//   payload_data          out  64             byte k in bits 8k+7:8k, first bit in the MSB
//   payload_bytes         out  4              valid bytes from byte 0, 1 to 8
//   payload_last          out  1              last beat of the job
//   status_valid          out  1              CB status valid
//   status_ready          in   1              CB status ready
//   status_job            out  4              job tag
//   status_cb             out  8              CB index
//   status_crc_ok         out  1              CB CRC passed
//   status_skipped        out  1              CB was skipped
//   status_iterations     out  5              iterations used
//   status_last_cb        out  1              last CB of the job
//   status_tb_crc_ok      out  1              TB CRC passed (last CB only)
//
// crc_valid is a one-cycle pulse exactly three cycles after the handshake of
// the readout's last column. The ports of core 1 are left unused, and its
// outputs read zero, in a one-core build.

module alm_crc_deseg_tb
  import alm_pkg::*;
#(
    localparam int PARAM_BITS = $bits(job_param_t)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // slot table
    input  logic                  param_we,
    input  logic [    SLOT_W-1:0] param_slot,
    input  logic [PARAM_BITS-1:0] param_data,
    input  logic                  status_we,
    input  logic [    SLOT_W-1:0] status_slot,
    input  logic [  STATUS_W-1:0] status_data,
    input  logic [ JOB_SLOTS-1:0] slot_ready,
    input  logic [ JOB_SLOTS-1:0] slot_lap,
    input  logic [ JOB_SLOTS-1:0] slot_abort,
    input  logic [ JOB_SLOTS-1:0] slot_wb_done,
    // readout of core 0
    input  logic                  core0_col_valid,
    output logic                  core0_col_ready,
    input  logic [     SEQ_W-1:0] core0_col_job,
    input  logic [      CB_W-1:0] core0_col_cb,
    input  logic [           4:0] core0_col_column,
    input  logic [         P-1:0] core0_col_bits,
    input  logic                  core0_col_last,
    output logic                  core0_crc_valid,
    output logic                  core0_crc_pass,
    input  logic                  core0_done_valid,
    output logic                  core0_done_ready,
    input  logic [     SEQ_W-1:0] core0_done_job,
    input  logic [      CB_W-1:0] core0_done_cb,
    input  logic                  core0_done_skip,
    input  logic                  core0_done_commit,
    input  logic [    ITER_W-1:0] core0_done_iterations,
    input  logic                  core0_done_last_cb,
    // readout of core 1
    input  logic                  core1_col_valid,
    output logic                  core1_col_ready,
    input  logic [     SEQ_W-1:0] core1_col_job,
    input  logic [      CB_W-1:0] core1_col_cb,
    input  logic [           4:0] core1_col_column,
    input  logic [         P-1:0] core1_col_bits,
    input  logic                  core1_col_last,
    output logic                  core1_crc_valid,
    output logic                  core1_crc_pass,
    input  logic                  core1_done_valid,
    output logic                  core1_done_ready,
    input  logic [     SEQ_W-1:0] core1_done_job,
    input  logic [      CB_W-1:0] core1_done_cb,
    input  logic                  core1_done_skip,
    input  logic                  core1_done_commit,
    input  logic [    ITER_W-1:0] core1_done_iterations,
    input  logic                  core1_done_last_cb,
    // dispatch order
    input  logic                  order_valid,
    output logic                  order_ready,
    input  logic                  order_core,
    input  logic [     SEQ_W-1:0] order_job,
    input  logic [      CB_W-1:0] order_cb,
    output logic [           3:0] cores,
    // payload
    output logic                  payload_valid,
    input  logic                  payload_ready,
    output logic [     SEQ_W-1:0] payload_job,
    output logic [          63:0] payload_data,
    output logic [           3:0] payload_bytes,
    output logic                  payload_last,
    // CB status
    output logic                  status_valid,
    input  logic                  status_ready,
    output logic [     SEQ_W-1:0] status_job,
    output logic [      CB_W-1:0] status_cb,
    output logic                  status_crc_ok,
    output logic                  status_skipped,
    output logic [    ITER_W-1:0] status_iterations,
    output logic                  status_last_cb,
    output logic                  status_tb_crc_ok
);

  // ===========================================================================
  // Slot table
  // ===========================================================================

  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_slot_rd_if #(.T(crc_slot_t)) crc_rd[DEC_CORES] ();
  alm_slot_rd_if #(.T(unpack_slot_t)) unpack_rd ();
  alm_slot_rd_if #(.T(pack_slot_t)) pack_rd ();

  alm_tb_slot_table u_slot_table (
      .clk        (clk),
      .param_we   (param_we),
      .param_slot (param_slot),
      .param_data (param_data),
      .status_we  (status_we),
      .status_slot(status_slot),
      .status_data(status_data),
      .ready      (slot_ready),
      .lap        (slot_lap),
      .abort      (slot_abort),
      .wb_done    (slot_wb_done),
      .slots      (slots),
      .slot_view  (slot_view)
  );

  // Read ports answered from the table
  for (genvar core = 0; core < DEC_CORES; core++) begin : g_crc_rd
    assign crc_rd[core].fields = crc_slot(slot_view.param[crc_rd[core].slot]);
  end

  assign unpack_rd.fields = unpack_slot(slot_view.param[unpack_rd.slot]);
  assign pack_rd.fields   = pack_slot(slot_view.param[pack_rd.slot]);

  // ===========================================================================
  // Readouts
  // ===========================================================================

  localparam int BenchCores = 2;

  logic        [BenchCores-1:0] col_valid;
  logic        [BenchCores-1:0] col_ready;
  dec_column_t [BenchCores-1:0] col;
  logic        [BenchCores-1:0] crc_valid;
  logic        [BenchCores-1:0] crc_pass;
  logic        [BenchCores-1:0] done_valid;
  logic        [BenchCores-1:0] done_ready;
  dec_done_t   [BenchCores-1:0] done;

  assign col_valid          = {core1_col_valid, core0_col_valid};
  assign col[0].job         = core0_col_job;
  assign col[0].cb          = core0_col_cb;
  assign col[0].column      = core0_col_column;
  assign col[0].bits        = core0_col_bits;
  assign col[0].last        = core0_col_last;
  assign col[1].job         = core1_col_job;
  assign col[1].cb          = core1_col_cb;
  assign col[1].column      = core1_col_column;
  assign col[1].bits        = core1_col_bits;
  assign col[1].last        = core1_col_last;
  assign done_valid         = {core1_done_valid, core0_done_valid};
  assign done[0].job        = core0_done_job;
  assign done[0].cb         = core0_done_cb;
  assign done[0].skip       = core0_done_skip;
  assign done[0].commit     = core0_done_commit;
  assign done[0].iterations = core0_done_iterations;
  assign done[0].last_cb    = core0_done_last_cb;
  assign done[1].job        = core1_done_job;
  assign done[1].cb         = core1_done_cb;
  assign done[1].skip       = core1_done_skip;
  assign done[1].commit     = core1_done_commit;
  assign done[1].iterations = core1_done_iterations;
  assign done[1].last_cb    = core1_done_last_cb;

  assign core0_col_ready    = col_ready[0];
  assign core0_crc_valid    = crc_valid[0];
  assign core0_crc_pass     = crc_pass[0];
  assign core0_done_ready   = done_ready[0];
  assign core1_col_ready    = col_ready[1];
  assign core1_crc_valid    = crc_valid[1];
  assign core1_crc_pass     = crc_pass[1];
  assign core1_done_ready   = done_ready[1];

  alm_readout_if readout[DEC_CORES] ();

  for (genvar core = 0; core < BenchCores; core++) begin : g_readout
    if (core < DEC_CORES) begin : g_used
      assign readout[core].col_valid  = col_valid[core];
      assign readout[core].col        = col[core];
      assign readout[core].done_valid = done_valid[core];
      assign readout[core].done       = done[core];
      assign col_ready[core]          = readout[core].col_ready;
      assign crc_valid[core]          = readout[core].crc_valid;
      assign crc_pass[core]           = readout[core].crc_pass;
      assign done_ready[core]         = readout[core].done_ready;
    end else begin : g_unused
      assign col_ready[core]  = 1'b0;
      assign crc_valid[core]  = 1'b0;
      assign crc_pass[core]   = 1'b0;
      assign done_ready[core] = 1'b0;
    end
  end

  assign cores = 4'(DEC_CORES);

  // ===========================================================================
  // Dispatch order
  // ===========================================================================

  alm_stream_if #(
      .T(dec_order_t)
  ) order (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign order.valid     = order_valid;
  assign order.data.core = CORE_W'(order_core);
  assign order.data.job  = order_job;
  assign order.data.cb   = order_cb;
  assign order_ready     = order.ready;

  // ===========================================================================
  // Output streams
  // ===========================================================================

  alm_stream_if #(
      .T(payload_beat_t)
  ) payload (
      .clk  (clk),
      .rst_n(rst_n)
  );

  alm_stream_if #(
      .T(cb_status_t)
  ) cb_status (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign payload_valid     = payload.valid;
  assign payload.ready     = payload_ready;
  assign payload_job       = payload.data.job;
  assign payload_data      = payload.data.data;
  assign payload_bytes     = payload.data.bytes;
  assign payload_last      = payload.data.last;

  assign status_valid      = cb_status.valid;
  assign cb_status.ready   = status_ready;
  assign status_job        = cb_status.data.job;
  assign status_cb         = cb_status.data.cb;
  assign status_crc_ok     = cb_status.data.crc_ok;
  assign status_skipped    = cb_status.data.skipped;
  assign status_iterations = cb_status.data.iterations;
  assign status_last_cb    = cb_status.data.last_cb;
  assign status_tb_crc_ok  = cb_status.data.tb_crc_ok;

  // ===========================================================================
  // Unit
  // ===========================================================================

  alm_crc_deseg u_crc_deseg (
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

endmodule
