// =============================================================================
// alm_crc_deseg_tb.sv : flat test wrapper for CRC and desegmentation
// =============================================================================

// Ports of the wrapper, all sampled on the rising edge of clk:
//
//   Port                Dir  Width          Use
//   ------------------  ---  -------------  -----------------------------------------
//   clk, rst_n          in   1              clock, synchronous active-low reset
//   param_we            in   1              load param_data into slot param_slot
//   param_slot          in   3              slot index
//   param_data          in   PARAM_BITS     packed alm_pkg::job_param_t
//   status_we           in   1              load status_data into status_slot
//   status_slot         in   3              slot index
//   status_data         in   16             slot status flags
//   slot_ready          in   8              per-slot ready level
//   slot_lap            in   8              per-slot lap bit (tag bit 3)
//   slot_abort          in   8              per-slot abort level
//   slot_wb_done        in   8              per-slot write-back done level
//   col_valid           in   1              readout column valid
//   col_ready           out  1              readout column ready
//   col_job             in   4              job tag
//   col_cb              in   8              CB index
//   col_column          in   5              systematic column, 0 first
//   col_bits            in   P              hard decisions, bit k of CB in lane k mod Zc
//   col_last            in   1              last column of the readout
//   crc_valid           out  1              CB CRC result of the readout
//   crc_pass            out  1              CB CRC remainder was zero
//   done_valid          in   1              decision valid
//   done_ready          out  1              decision ready
//   done_job            in   4              job tag
//   done_cb             in   8              CB index
//   done_skip           in   1              skipped CB, no columns were sent
//   done_commit         in   1              keep the readout (0 = discard)
//   done_iterations     in   5              iterations used
//   done_last_cb        in   1              last CB of the job
//   payload_valid       out  1              payload beat valid
//   payload_ready       in   1              payload beat ready
//   payload_job         out  4              job tag
//   payload_data        out  64             byte k in bits 8k+7:8k, first bit in the MSB
//   payload_bytes       out  4              valid bytes from byte 0, 1 to 8
//   payload_last        out  1              last beat of the job
//   status_valid        out  1              CB status valid
//   status_ready        in   1              CB status ready
//   status_job          out  4              job tag
//   status_cb           out  8              CB index
//   status_crc_ok       out  1              CB CRC passed
//   status_skipped      out  1              CB was skipped
//   status_iterations   out  5              iterations used
//   status_last_cb      out  1              last CB of the job
//   status_tb_crc_ok    out  1              TB CRC passed (last CB only)
//
// crc_valid is a one-cycle pulse exactly three cycles after the handshake of
// the readout's last column.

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
    // readout
    input  logic                  col_valid,
    output logic                  col_ready,
    input  logic [     SEQ_W-1:0] col_job,
    input  logic [      CB_W-1:0] col_cb,
    input  logic [           4:0] col_column,
    input  logic [         P-1:0] col_bits,
    input  logic                  col_last,
    output logic                  crc_valid,
    output logic                  crc_pass,
    input  logic                  done_valid,
    output logic                  done_ready,
    input  logic [     SEQ_W-1:0] done_job,
    input  logic [      CB_W-1:0] done_cb,
    input  logic                  done_skip,
    input  logic                  done_commit,
    input  logic [    ITER_W-1:0] done_iterations,
    input  logic                  done_last_cb,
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
  alm_slot_rd_if #(.T(crc_slot_t)) crc_rd ();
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
  assign crc_rd.fields    = crc_slot(slot_view.param[crc_rd.slot]);
  assign unpack_rd.fields = unpack_slot(slot_view.param[unpack_rd.slot]);
  assign pack_rd.fields   = pack_slot(slot_view.param[pack_rd.slot]);

  // ===========================================================================
  // Readout
  // ===========================================================================

  alm_readout_if readout ();

  assign readout.col_valid       = col_valid;
  assign col_ready               = readout.col_ready;
  assign readout.col.job         = col_job;
  assign readout.col.cb          = col_cb;
  assign readout.col.column      = col_column;
  assign readout.col.bits        = col_bits;
  assign readout.col.last        = col_last;
  assign crc_valid               = readout.crc_valid;
  assign crc_pass                = readout.crc_pass;
  assign readout.done_valid      = done_valid;
  assign done_ready              = readout.done_ready;
  assign readout.done.job        = done_job;
  assign readout.done.cb         = done_cb;
  assign readout.done.skip       = done_skip;
  assign readout.done.commit     = done_commit;
  assign readout.done.iterations = done_iterations;
  assign readout.done.last_cb    = done_last_cb;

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
      .payload  (payload),
      .cb_status(cb_status)
  );

endmodule
