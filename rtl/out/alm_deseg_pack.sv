// =============================================================================
// alm_deseg_pack.sv : byte packing and transport-block CRC
// =============================================================================

// Words leave the TB CRC with zeros after the job's last bit. Trailing zeros
// multiply the remainder by a unit modulo the generator, so the zero test
// still decides the check.
module alm_deseg_pack
  import alm_pkg::*;
  import alm_out_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // chunks and their job's geometry
    input  logic                                 chunk_valid,
    output logic                                 chunk_ready,
    input  deseg_chunk_t                         chunk,
    input  logic                [BYTE_CNT_W-1:0] job_bytes,
    input  logic                                 job_crc24,
    // outputs
           alm_stream_if.source                  payload,
           alm_stream_if.source                  cb_status
);

  localparam int StreamDepth = 4;
  localparam int WideW = 2 * CHUNK_W;
  localparam int WordBytes = CHUNK_W / 8;

  localparam logic [CHUNK_W-1:0][CRC_W-1:0] WordM24A = word_matrix(CRC_SEL_24A);
  localparam logic [CHUNK_W-1:0][CRC_W-1:0] WordM16 = word_matrix(CRC_SEL_16);
  localparam logic [CRC_W-1:0][CRC_W-1:0] StateM24A = state_matrix(CRC_SEL_24A);
  localparam logic [CRC_W-1:0][CRC_W-1:0] StateM16 = state_matrix(CRC_SEL_16);

  // ===========================================================================
  // Job state
  // ===========================================================================

  logic                       active;
  logic                       flush;
  logic     [    CHUNK_W-1:0] acc;
  logic     [CHUNK_CNT_W-2:0] fill;
  logic     [ BYTE_CNT_W-1:0] bytes_left;
  logic     [      CRC_W-1:0] crc_q;
  logic                       crc24_q;
  logic                       skip_seen;
  job_tag_t                   job_q;
  logic     [       CB_W-1:0] stash_cb;
  logic                       stash_skip;
  logic                       stash_crc_ok;
  logic     [     ITER_W-1:0] stash_iterations;

  logic                       pay_in_ready;
  logic                       stat_in_ready;
  logic                       fire;
  logic                       advance;

  assign chunk_ready = !flush && pay_in_ready && stat_in_ready;
  assign fire        = chunk_valid && chunk_ready;
  assign advance     = flush && pay_in_ready && stat_in_ready;

  // ===========================================================================
  // Merge
  // ===========================================================================

  logic [BYTE_CNT_W-1:0] bytes_now;
  logic [     CRC_W-1:0] crc_now;
  logic                  crc24_now;
  logic                  skip_now;
  logic [     WideW-1:0] merged;
  logic [ CHUNK_CNT_W:0] total;
  logic                  wide;
  logic                  emit;
  logic [   CHUNK_W-1:0] word;

  assign bytes_now = active ? bytes_left : job_bytes;
  assign crc_now   = active ? crc_q : '0;
  assign crc24_now = active ? crc24_q : job_crc24;
  assign skip_now  = flush ? skip_seen : ((active && skip_seen) || chunk.skip);

  assign merged    = WideW'(acc) | (WideW'(chunk.bits) << fill);
  assign total     = (CHUNK_CNT_W + 1)'(fill) + (CHUNK_CNT_W + 1)'(chunk.count);
  assign wide      = (total > (CHUNK_CNT_W + 1)'(CHUNK_W));

  assign emit      = advance || (fire && ((total >= (CHUNK_CNT_W + 1)'(CHUNK_W)) || chunk.job_end));
  assign word      = flush ? acc : merged[CHUNK_W-1:0];

  // ===========================================================================
  // TB CRC, 64 bits per cycle
  // ===========================================================================

  logic [CRC_W-1:0] crc_next;

  always_comb begin
    crc_next = '0;
    for (int column = 0; column < CRC_W; column++) begin
      crc_next ^= (crc24_now ? StateM24A[column] : StateM16[column]) & {CRC_W{crc_now[column]}};
    end
    for (int bit_index = 0; bit_index < CHUNK_W; bit_index++) begin
      crc_next ^= (crc24_now ? WordM24A[bit_index] : WordM16[bit_index]) & {CRC_W{word[bit_index]}};
    end
  end

  // ===========================================================================
  // Payload beat
  // ===========================================================================

  payload_beat_t       beat;
  logic                beat_push;
  logic          [3:0] beat_bytes;

  assign beat_bytes = (bytes_now >= BYTE_CNT_W'(WordBytes)) ? 4'(WordBytes) : 4'(bytes_now);
  assign beat_push  = emit && (bytes_now != '0);

  // First bit of each byte goes to its most significant bit
  always_comb begin
    beat       = '0;
    beat.job   = flush ? job_q : chunk.job;
    beat.bytes = beat_bytes;
    beat.last  = (bytes_now <= BYTE_CNT_W'(WordBytes));
    for (int byte_index = 0; byte_index < WordBytes; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        beat.data[8*byte_index+7-bit_index] = word[8*byte_index+bit_index];
      end
    end
  end

  // ===========================================================================
  // CB status
  // ===========================================================================

  cb_status_t status;
  logic       status_push;
  logic       job_done;

  assign job_done    = advance || (fire && chunk.job_end && !wide);
  assign status_push = advance || (fire && chunk.cb_end && !(chunk.job_end && wide));

  always_comb begin
    status            = '0;
    status.job        = flush ? job_q : chunk.job;
    status.cb         = flush ? stash_cb : chunk.cb;
    status.crc_ok     = flush ? stash_crc_ok : chunk.crc_ok;
    status.skipped    = flush ? stash_skip : chunk.skip;
    status.iterations = flush ? stash_iterations : chunk.iterations;
    status.last_cb    = flush || chunk.job_end;
    status.tb_crc_ok  = job_done && (crc_next == '0) && !skip_now;
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active    <= 1'b0;
      flush     <= 1'b0;
      acc       <= '0;
      fill      <= '0;
      skip_seen <= 1'b0;
    end else if (advance) begin
      active <= 1'b0;
      flush  <= 1'b0;
      acc    <= '0;
      fill   <= '0;
    end else if (fire) begin
      skip_seen <= skip_now;
      if (job_done) begin
        active <= 1'b0;
        acc    <= '0;
        fill   <= '0;
      end else begin
        active <= 1'b1;
        flush  <= chunk.job_end;
        if (emit) begin
          acc  <= merged[WideW-1:CHUNK_W];
          fill <= (CHUNK_CNT_W - 1)'(total - (CHUNK_CNT_W + 1)'(CHUNK_W));
        end else begin
          acc  <= merged[CHUNK_W-1:0];
          fill <= (CHUNK_CNT_W - 1)'(total);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      job_q   <= chunk.job;
      crc24_q <= crc24_now;
    end
    if (fire || advance) begin
      crc_q      <= emit ? crc_next : crc_now;
      bytes_left <= bytes_now - BYTE_CNT_W'(beat_push ? beat_bytes : 4'd0);
    end
    if (fire && chunk.cb_end) begin
      stash_cb         <= chunk.cb;
      stash_skip       <= chunk.skip;
      stash_crc_ok     <= chunk.crc_ok;
      stash_iterations <= chunk.iterations;
    end
  end

  // ===========================================================================
  // Output queues
  // ===========================================================================

  logic [$clog2(StreamDepth+1)-1:0] unused_payload_count;
  logic [$clog2(StreamDepth+1)-1:0] unused_status_count;

  alm_fifo #(
      .WIDTH($bits(payload_beat_t)),
      .DEPTH(StreamDepth)
  ) u_payload_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (pay_in_ready),
      .in_data  (beat),
      .out_valid(payload.valid),
      .out_ready(payload.ready),
      .out_data (payload.data),
      .count    (unused_payload_count)
  );

  alm_fifo #(
      .WIDTH($bits(cb_status_t)),
      .DEPTH(StreamDepth)
  ) u_status_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_push),
      .in_ready (stat_in_ready),
      .in_data  (status),
      .out_valid(cb_status.valid),
      .out_ready(cb_status.ready),
      .out_data (cb_status.data),
      .count    (unused_status_count)
  );

endmodule
