// =============================================================================
// alm_deseg_pack_flat.sv : byte packer with flat stream ports
// =============================================================================

module alm_deseg_pack_flat
  import alm_pkg::*;
  import alm_out_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  chunk_valid,
    output logic                  chunk_ready,
    input  deseg_chunk_t          chunk,
    input  logic [BYTE_CNT_W-1:0] job_bytes,
    input  logic                  job_crc24,
    output logic                  payload_valid,
    input  logic                  payload_ready,
    output payload_beat_t         payload_data,
    output logic                  status_valid,
    input  logic                  status_ready,
    output cb_status_t            status_data
);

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

  assign payload_valid   = payload.valid;
  assign payload_data    = payload.data;
  assign payload.ready   = payload_ready;
  assign status_valid    = cb_status.valid;
  assign status_data     = cb_status.data;
  assign cb_status.ready = status_ready;

  alm_deseg_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk      (chunk),
      .job_bytes  (job_bytes),
      .job_crc24  (job_crc24),
      .payload    (payload),
      .cb_status  (cb_status)
  );

endmodule
