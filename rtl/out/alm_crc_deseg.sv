// =============================================================================
// alm_crc_deseg.sv : CB CRC check, bit buffer and desegmentation
// =============================================================================

module alm_crc_deseg
  import alm_pkg::*;
  import alm_out_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_rd_if.reader    crc_rd,
          alm_slot_rd_if.reader    unpack_rd,
          alm_slot_rd_if.reader    pack_rd,
          alm_slot_view_if.monitor slot_view,
          alm_readout_if.deseg     readout,
          alm_stream_if.source     payload,
          alm_stream_if.source     cb_status
);

  localparam int CbQueueDepth = 4;
  localparam int CbLen = 24;

  typedef enum logic [1:0] {
    RO_IDLE,
    RO_COLUMNS,
    RO_WAIT_CRC,
    RO_WAIT_DONE
  } readout_state_e;

  // ===========================================================================
  // Readout sequencing
  // ===========================================================================

  readout_state_e       ro_state;
  logic                 fill_half;
  logic           [1:0] halves_busy;
  logic                 crc_ok_q;

  logic                 col_fire;
  logic                 done_fire;
  logic                 commit;
  logic                 release_half;
  logic                 cbq_in_ready;
  logic                 crc_valid;
  logic                 crc_pass;

  // Both readies stay low in reset, whatever the state registers hold
  assign readout.col_ready  = rst_n && ((ro_state == RO_IDLE) || (ro_state == RO_COLUMNS))
                              && (halves_busy != 2'd2);
  assign readout.done_ready = rst_n && cbq_in_ready
                              && ((ro_state == RO_IDLE) || (ro_state == RO_WAIT_DONE)
                                  || ((ro_state == RO_WAIT_CRC) && crc_valid));

  assign col_fire = readout.col_valid && readout.col_ready;
  assign done_fire = readout.done_valid && readout.done_ready;
  assign commit = done_fire && !readout.done.skip && readout.done.commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ro_state    <= RO_IDLE;
      fill_half   <= 1'b0;
      halves_busy <= '0;
      crc_ok_q    <= 1'b0;
    end else begin
      case (ro_state)
        RO_IDLE, RO_COLUMNS: begin
          if (col_fire) begin
            ro_state <= readout.col.last ? RO_WAIT_CRC : RO_COLUMNS;
          end
        end
        RO_WAIT_CRC: begin
          if (done_fire) begin
            ro_state <= RO_IDLE;
          end else if (crc_valid) begin
            ro_state <= RO_WAIT_DONE;
          end
        end
        RO_WAIT_DONE: begin
          if (done_fire) begin
            ro_state <= RO_IDLE;
          end
        end
        default: ro_state <= RO_IDLE;
      endcase

      if (crc_valid) begin
        crc_ok_q <= crc_pass;
      end

      if (commit) begin
        fill_half <= !fill_half;
      end
      halves_busy <= halves_busy + 2'(commit) - 2'(release_half);
    end
  end

  // Columns follow the decisions in CB order, so their CB index is not needed
  logic [CB_W-1:0] unused_col_cb;
  assign unused_col_cb = readout.col.cb;

  // ===========================================================================
  // CB CRC
  // ===========================================================================

  logic        [  SLOT_W-1:0] col_slot;
  logic        [CB_CNT_W-1:0] col_c;
  logic        [    ZC_W-1:0] col_zc;
  logic        [     K_W-1:0] col_k_prime;
  logic                       col_crc24;
  crc_matrix_t                col_azc;
  crc_sel_e                   col_sel;

  assign col_slot = tag_slot(readout.col.job);
  assign crc_rd.slot = col_slot;
  assign col_c = crc_rd.fields.c;
  assign col_zc = crc_rd.fields.zc;
  assign col_k_prime = crc_rd.fields.k_prime;
  assign col_crc24 = crc_rd.fields.tb_crc24;
  assign col_azc = crc_rd.fields.crc_azc;
  assign col_sel = (col_c > CB_CNT_W'(1)) ? CRC_SEL_24B : (col_crc24 ? CRC_SEL_24A : CRC_SEL_16);

  alm_crc_check u_crc_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (col_fire),
      .in_first  (ro_state == RO_IDLE),
      .in_last   (readout.col.last),
      .in_bits   (readout.col.bits),
      .in_zc     (col_zc),
      .in_k_prime(col_k_prime),
      .in_sel    (col_sel),
      .in_azc    (col_azc),
      .crc_valid (crc_valid),
      .crc_pass  (crc_pass)
  );

  assign readout.crc_valid = crc_valid;
  assign readout.crc_pass  = crc_pass;

  // ===========================================================================
  // CB bit buffer
  // ===========================================================================

  logic                  ram_re;
  logic [BIT_BUF_AW-1:0] ram_raddr;
  logic [         P-1:0] ram_rdata;
  logic [BIT_BUF_AW-1:0] ram_waddr;

  assign ram_waddr = (fill_half ? BIT_BUF_AW'(CB_COLS_MAX) : '0) + BIT_BUF_AW'(readout.col.column);

  alm_ram_1r1w #(
      .WORDS(BIT_BUF_WORDS),
      .WIDTH(P)
  ) u_bit_buffer (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (col_fire),
      .waddr(ram_waddr),
      .wdata(readout.col.bits)
  );

  // ===========================================================================
  // CB queue
  // ===========================================================================

  deseg_cb_t                              cbq_in;
  logic      [$clog2(CbQueueDepth+1)-1:0] unused_cbq_count;
  deseg_cb_t                              cbq_out;
  logic                                   cbq_out_valid;
  logic                                   cbq_out_ready;

  always_comb begin
    cbq_in            = '0;
    cbq_in.job        = readout.done.job;
    cbq_in.cb         = readout.done.cb;
    cbq_in.half       = fill_half;
    cbq_in.skip       = readout.done.skip;
    cbq_in.crc_ok     = crc_valid ? crc_pass : crc_ok_q;
    cbq_in.iterations = readout.done.iterations;
    cbq_in.last_cb    = readout.done.last_cb;
  end

  alm_fifo #(
      .WIDTH($bits(deseg_cb_t)),
      .DEPTH(CbQueueDepth)
  ) u_cb_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_fire && (readout.done.skip || readout.done.commit)),
      .in_ready (cbq_in_ready),
      .in_data  (cbq_in),
      .out_valid(cbq_out_valid),
      .out_ready(cbq_out_ready),
      .out_data (cbq_out),
      .count    (unused_cbq_count)
  );

  // ===========================================================================
  // Desegmentation
  // ===========================================================================

  logic         [  SLOT_W-1:0] cb_slot;
  logic         [CB_CNT_W-1:0] cb_c;
  logic         [    ZC_W-1:0] cb_zc;
  logic         [     K_W-1:0] cb_k_prime;
  logic         [     K_W-1:0] cb_data_bits;
  logic                        chunk_valid;
  logic                        chunk_ready;
  deseg_chunk_t                chunk;

  assign cb_slot        = tag_slot(cbq_out.job);
  assign unpack_rd.slot = cb_slot;
  assign cb_c           = unpack_rd.fields.c;
  assign cb_zc          = unpack_rd.fields.zc;
  assign cb_k_prime     = unpack_rd.fields.k_prime;
  assign cb_data_bits   = cb_k_prime - ((cb_c > CB_CNT_W'(1)) ? K_W'(CbLen) : '0);

  alm_deseg_unpack u_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .cb_valid    (cbq_out_valid),
      .cb_ready    (cbq_out_ready),
      .cb          (cbq_out),
      .cb_zc       (cb_zc),
      .cb_data_bits(cb_data_bits),
      .ram_re      (ram_re),
      .ram_raddr   (ram_raddr),
      .ram_rdata   (ram_rdata),
      .release_half(release_half),
      .chunk_valid (chunk_valid),
      .chunk_ready (chunk_ready),
      .chunk       (chunk)
  );

  logic [SLOT_W-1:0] chunk_slot;
  logic [ TBS_W-1:3] chunk_tbs;
  logic              chunk_crc24;

  assign chunk_slot = tag_slot(chunk.job);
  assign pack_rd.slot = chunk_slot;
  assign chunk_tbs = pack_rd.fields.tbs[TBS_W-1:3];
  assign chunk_crc24 = pack_rd.fields.tb_crc24;

  alm_deseg_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk      (chunk),
      .job_bytes  (chunk_tbs),
      .job_crc24  (chunk_crc24),
      .payload    (payload),
      .cb_status  (cb_status)
  );

endmodule
