// =============================================================================
// alm_ldpc_tb.sv : flat test wrapper of the LDPC decoder
// =============================================================================

// The wrapper holds its own job-slot table, loaded by the testbench, and
// brings every decoder interface out as flat ports. All ports are sampled on
// the rising edge of clk.
//
// | Port                | Dir | Width          | Description                                   |
// |---------------------|-----|----------------|-----------------------------------------------|
// | clk, rst_n          | in  | 1              | clock, synchronous active-low reset           |
// | slot_load_valid     | in  | 1              | write slot_load_param into a slot, set ready  |
// | slot_load_index     | in  | SLOT_W         | slot written (job tag mod 8)                  |
// | slot_load_lap       | in  | 1              | lap bit of the loaded job (tag bit SLOT_W)    |
// | slot_load_param     | in  | PARAM_W        | packed alm_pkg::job_param_t                   |
// | slot_free_valid     | in  | 1              | clear ready of slot_free_index                |
// | slot_free_index     | in  | SLOT_W         | slot freed                                    |
// | slot_abort          | in  | JOB_SLOTS      | abort mark per slot, level                    |
// | token_valid         | in  | 1              | CB token offered                              |
// | token_ready         | out | 1              | CB token taken                                |
// | token_job           | in  | SEQ_W          | job tag                                       |
// | token_cb            | in  | CB_W           | CB index                                      |
// | token_buffer        | in  | BUF_W          | CB buffer holding the CB                      |
// | token_skip          | in  | 1              | CB skipped                                    |
// | token_last_cb       | in  | 1              | last CB of the job                            |
// | col_req             | out | 1              | column read request                           |
// | col_req_buffer      | out | BUF_W          | CB buffer read                                |
// | col_req_column      | out | COL_W          | column read, 2 to 67                          |
// | col_rsp_valid       | in  | 1              | column data, DEC_COL_LATENCY after col_req    |
// | col_rsp_llr         | in  | P * LLR_W      | lane i in bits 8i+7:8i, signed, saturated     |
// | release_valid       | out | 1              | copy-in of a token done, pulse                |
// | release_buffer      | out | BUF_W          | buffer released                               |
// | ro_col_valid        | out | 1              | readout column offered                        |
// | ro_col_ready        | in  | 1              | readout column taken                          |
// | ro_col_job          | out | SEQ_W          | job tag                                       |
// | ro_col_cb           | out | CB_W           | CB index                                      |
// | ro_col_column       | out | 5              | column, 0 to 21 (graph 1) or 0 to 9 (graph 2) |
// | ro_col_bits         | out | P              | hard decision of lane i in bit i, 1 = P < 0   |
// | ro_col_last         | out | 1              | last systematic column                        |
// | ro_crc_valid        | in  | 1              | CB CRC result of the last readout             |
// | ro_crc_pass         | in  | 1              | CB CRC passed                                 |
// | ro_done_valid       | out | 1              | CB decision offered                           |
// | ro_done_ready       | in  | 1              | CB decision taken                             |
// | ro_done_job         | out | SEQ_W          | job tag                                       |
// | ro_done_cb          | out | CB_W           | CB index                                      |
// | ro_done_skip        | out | 1              | skipped CB, no readout was sent               |
// | ro_done_commit      | out | 1              | 1 commits the readout, 0 discards it          |
// | ro_done_iterations  | out | ITER_W         | iterations used                               |
// | ro_done_last_cb     | out | 1              | last CB of the job                            |
//
// The wrapper parameter DEC_COL_LATENCY is passed to the decoder, which counts
// on col_rsp_valid and not on the constant.

module alm_ldpc_tb
  import alm_pkg::*;
#(
    parameter  int DEC_COL_LATENCY = COL_READ_LATENCY,
    localparam int PARAM_W         = $bits(job_param_t)
) (
    input logic clk,
    input logic rst_n,

    // -------------------------------------------------------------------------
    // Slot table
    // -------------------------------------------------------------------------
    input logic                 slot_load_valid,
    input logic [   SLOT_W-1:0] slot_load_index,
    input logic                 slot_load_lap,
    input logic [  PARAM_W-1:0] slot_load_param,
    input logic                 slot_free_valid,
    input logic [   SLOT_W-1:0] slot_free_index,
    input logic [JOB_SLOTS-1:0] slot_abort,

    // -------------------------------------------------------------------------
    // CB tokens
    // -------------------------------------------------------------------------
    input  logic             token_valid,
    output logic             token_ready,
    input  logic [SEQ_W-1:0] token_job,
    input  logic [ CB_W-1:0] token_cb,
    input  logic [BUF_W-1:0] token_buffer,
    input  logic             token_skip,
    input  logic             token_last_cb,

    // -------------------------------------------------------------------------
    // CB buffer columns
    // -------------------------------------------------------------------------
    output logic               col_req,
    output logic [  BUF_W-1:0] col_req_buffer,
    output logic [  COL_W-1:0] col_req_column,
    input  logic               col_rsp_valid,
    input  logic [P*LLR_W-1:0] col_rsp_llr,
    output logic               release_valid,
    output logic [  BUF_W-1:0] release_buffer,

    // -------------------------------------------------------------------------
    // Readout
    // -------------------------------------------------------------------------
    output logic              ro_col_valid,
    input  logic              ro_col_ready,
    output logic [ SEQ_W-1:0] ro_col_job,
    output logic [  CB_W-1:0] ro_col_cb,
    output logic [       4:0] ro_col_column,
    output logic [     P-1:0] ro_col_bits,
    output logic              ro_col_last,
    input  logic              ro_crc_valid,
    input  logic              ro_crc_pass,
    output logic              ro_done_valid,
    input  logic              ro_done_ready,
    output logic [ SEQ_W-1:0] ro_done_job,
    output logic [  CB_W-1:0] ro_done_cb,
    output logic              ro_done_skip,
    output logic              ro_done_commit,
    output logic [ITER_W-1:0] ro_done_iterations,
    output logic              ro_done_last_cb
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------

  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_slot_rd_if #(.T(ldpc_slot_t)) ldpc_rd ();
  alm_cbb_col_if dec_col ();
  alm_readout_if readout ();

  alm_stream_if #(
      .T(cb_token_t)
  ) dec_token (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  // Ready and lap follow loads and frees
  logic [JOB_SLOTS-1:0] slot_ready;
  logic [JOB_SLOTS-1:0] slot_lap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_ready <= '0;
      slot_lap   <= '0;
    end else begin
      if (slot_free_valid) begin
        slot_ready[slot_free_index] <= 1'b0;
      end
      if (slot_load_valid) begin
        slot_ready[slot_load_index] <= 1'b1;
        slot_lap[slot_load_index]   <= slot_load_lap;
      end
    end
  end

  alm_tb_slot_table #(
      .STATUS(1'b0)
  ) u_slot_table (
      .clk        (clk),
      .param_we   (slot_load_valid),
      .param_slot (slot_load_index),
      .param_data (slot_load_param),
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
  assign ldpc_rd.fields         = ldpc_slot(slot_view.param[ldpc_rd.slot]);

  // ---------------------------------------------------------------------------
  // Flat ports
  // ---------------------------------------------------------------------------

  assign dec_token.valid        = token_valid;
  assign dec_token.data.job     = token_job;
  assign dec_token.data.cb      = token_cb;
  assign dec_token.data.buffer  = token_buffer;
  assign dec_token.data.skip    = token_skip;
  assign dec_token.data.last_cb = token_last_cb;
  assign token_ready            = dec_token.ready;

  assign col_req                = dec_col.req;
  assign col_req_buffer         = dec_col.req_buffer;
  assign col_req_column         = dec_col.req_column;
  assign dec_col.rsp_valid      = col_rsp_valid;
  assign dec_col.rsp_llr        = col_rsp_llr;
  assign release_valid          = dec_col.release_valid;
  assign release_buffer         = dec_col.release_buffer;

  assign ro_col_valid           = readout.col_valid;
  assign readout.col_ready      = ro_col_ready;
  assign ro_col_job             = readout.col.job;
  assign ro_col_cb              = readout.col.cb;
  assign ro_col_column          = readout.col.column;
  assign ro_col_bits            = readout.col.bits;
  assign ro_col_last            = readout.col.last;
  assign readout.crc_valid      = ro_crc_valid;
  assign readout.crc_pass       = ro_crc_pass;
  assign ro_done_valid          = readout.done_valid;
  assign readout.done_ready     = ro_done_ready;
  assign ro_done_job            = readout.done.job;
  assign ro_done_cb             = readout.done.cb;
  assign ro_done_skip           = readout.done.skip;
  assign ro_done_commit         = readout.done.commit;
  assign ro_done_iterations     = readout.done.iterations;
  assign ro_done_last_cb        = readout.done.last_cb;

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------

  alm_ldpc #(
      .DEC_COL_LATENCY(DEC_COL_LATENCY)
  ) u_ldpc (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .slot_rd  (ldpc_rd),
      .dec_token(dec_token),
      .dec_col  (dec_col),
      .readout  (readout)
  );

endmodule
