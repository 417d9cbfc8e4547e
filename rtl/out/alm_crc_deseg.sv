// =============================================================================
// alm_crc_deseg.sv : CB CRC checks, bit buffers and desegmentation
// =============================================================================

module alm_crc_deseg
  import alm_pkg::*;
  import alm_out_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_rd_if.reader    crc_rd   [DEC_CORES],
          alm_slot_rd_if.reader    unpack_rd,
          alm_slot_rd_if.reader    pack_rd,
          alm_slot_view_if.monitor slot_view,
          alm_readout_if.deseg     readout  [DEC_CORES],
          alm_stream_if.sink       order,
          alm_stream_if.source     payload,
          alm_stream_if.source     cb_status
);

  localparam int CbLen = 24;

  typedef enum logic [1:0] {
    RO_IDLE,
    RO_COLUMNS,
    RO_WAIT_CRC,
    RO_WAIT_DONE
  } readout_state_e;

  // ===========================================================================
  // Per-core signals
  // ===========================================================================

  logic        [DEC_CORES-1:0]                 col_valid;
  logic        [DEC_CORES-1:0]                 col_ready;
  dec_column_t [DEC_CORES-1:0]                 col;
  logic        [DEC_CORES-1:0]                 done_valid;
  logic        [DEC_CORES-1:0]                 done_ready;
  dec_done_t   [DEC_CORES-1:0]                 done;
  logic        [DEC_CORES-1:0]                 crc_done;
  logic        [DEC_CORES-1:0][           1:0] core_halves_busy;

  logic        [DEC_CORES-1:0]                 buffer_we;
  logic        [DEC_CORES-1:0][BIT_BUF_AW-1:0] buffer_waddr;
  logic        [DEC_CORES-1:0]                 buffer_re;
  logic        [DEC_CORES-1:0][         P-1:0] buffer_rdata;
  logic        [DEC_CORES-1:0]                 buffer_release;

  logic        [DEC_CORES-1:0]                 entry_valid;
  logic        [DEC_CORES-1:0]                 entry_ready;
  deseg_cb_t   [DEC_CORES-1:0]                 entry;

  // Read by the bound checker only
  logic                                        unused_checked;
  assign unused_checked = ^{crc_done, core_halves_busy};

  // Unpacker side of the bit buffers
  logic                  ram_re;
  logic [    CORE_W-1:0] ram_core;
  logic [BIT_BUF_AW-1:0] ram_raddr;
  logic [         P-1:0] ram_rdata;
  logic                  release_half;

  for (genvar core = 0; core < DEC_CORES; core++) begin : g_core

    // =========================================================================
    // Readout sequencing
    // =========================================================================

    readout_state_e       ro_state;
    logic                 fill_half;
    logic           [1:0] halves_busy;
    logic                 crc_ok_q;

    logic                 col_fire;
    logic                 done_fire;
    logic                 commit;
    logic                 crc_valid;
    logic                 crc_pass;

    assign col_valid[core] = readout[core].col_valid;
    assign col[core] = readout[core].col;
    assign done_valid[core] = readout[core].done_valid;
    assign done[core] = readout[core].done;

    // Both readies stay low in reset, whatever the state registers hold. A
    // readout needs a free entry and a free half, and it cannot fill an entry
    // of its own before its done, so both stay free until then.
    assign col_ready[core] = rst_n && ((ro_state == RO_IDLE) || (ro_state == RO_COLUMNS))
                             && entry_ready[core]
                             && (halves_busy != 2'd2);
    assign done_ready[core] = rst_n && entry_ready[core]
                              && ((ro_state == RO_IDLE) || (ro_state == RO_WAIT_DONE)
                                  || ((ro_state == RO_WAIT_CRC) && crc_valid));

    assign readout[core].col_ready = col_ready[core];
    assign readout[core].done_ready = done_ready[core];

    assign col_fire = col_valid[core] && col_ready[core];
    assign done_fire = done_valid[core] && done_ready[core];
    assign commit = done_fire && !done[core].skip && done[core].commit;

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
              ro_state <= col[core].last ? RO_WAIT_CRC : RO_COLUMNS;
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
        halves_busy <= halves_busy + 2'(commit) - 2'(buffer_release[core]);
      end
    end

    assign core_halves_busy[core] = halves_busy;

    // Columns follow the decisions in CB order, so their CB index is not needed
    logic [CB_W-1:0] unused_col_cb;
    assign unused_col_cb = col[core].cb;

    // =========================================================================
    // CB CRC
    // =========================================================================

    logic        [CB_CNT_W-1:0] col_c;
    logic        [    ZC_W-1:0] col_zc;
    logic        [     K_W-1:0] col_k_prime;
    logic                       col_crc24;
    crc_matrix_t                col_azc;
    crc_sel_e                   col_sel;

    assign crc_rd[core].slot = tag_slot(col[core].job);
    assign col_c = crc_rd[core].fields.c;
    assign col_zc = crc_rd[core].fields.zc;
    assign col_k_prime = crc_rd[core].fields.k_prime;
    assign col_crc24 = crc_rd[core].fields.tb_crc24;
    assign col_azc = crc_rd[core].fields.crc_azc;
    assign col_sel = (col_c > CB_CNT_W'(1)) ? CRC_SEL_24B : (col_crc24 ? CRC_SEL_24A : CRC_SEL_16);

    alm_crc_check u_crc_check (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (col_fire),
        .in_first  (ro_state == RO_IDLE),
        .in_last   (col[core].last),
        .in_bits   (col[core].bits),
        .in_zc     (col_zc),
        .in_k_prime(col_k_prime),
        .in_sel    (col_sel),
        .in_azc    (col_azc),
        .crc_valid (crc_valid),
        .crc_pass  (crc_pass)
    );

    assign readout[core].crc_valid = crc_valid;
    assign readout[core].crc_pass = crc_pass;
    assign crc_done[core] = crc_valid;

    // =========================================================================
    // CB bit buffer
    // =========================================================================

    assign buffer_we[core] = col_fire;
    assign buffer_waddr[core]   = (fill_half ? BIT_BUF_AW'(CB_COLS_MAX) : '0)
                                  + BIT_BUF_AW'(col[core].column);
    assign buffer_re[core] = ram_re && (ram_core == CORE_W'(core));
    assign buffer_release[core] = release_half && (ram_core == CORE_W'(core));

    alm_ram_1r1w #(
        .WORDS(BIT_BUF_WORDS),
        .WIDTH(P)
    ) u_bit_buffer (
        .clk  (clk),
        .re   (buffer_re[core]),
        .raddr(ram_raddr),
        .rdata(buffer_rdata[core]),
        .we   (buffer_we[core]),
        .waddr(buffer_waddr[core]),
        .wdata(col[core].bits)
    );

    // =========================================================================
    // Queue entry
    // =========================================================================

    deseg_cb_t queue_entry;

    always_comb begin
      queue_entry            = '0;
      queue_entry.job        = done[core].job;
      queue_entry.cb         = done[core].cb;
      queue_entry.core       = CORE_W'(core);
      queue_entry.half       = fill_half;
      queue_entry.skip       = done[core].skip;
      queue_entry.crc_ok     = crc_valid ? crc_pass : crc_ok_q;
      queue_entry.iterations = done[core].iterations;
      queue_entry.last_cb    = done[core].last_cb;
    end

    assign entry[core]       = queue_entry;
    assign entry_valid[core] = done_fire && (done[core].skip || done[core].commit);

  end

  // ===========================================================================
  // Read data of the named core
  // ===========================================================================

  // The select is the core of the last read, because read data holds until the
  // next read of the same buffer
  if (DEC_CORES > 1) begin : g_read_select
    logic [CORE_W-1:0] read_core;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_core <= '0;
      end else if (ram_re) begin
        read_core <= ram_core;
      end
    end

    assign ram_rdata = buffer_rdata[read_core];
  end else begin : g_read_single
    assign ram_rdata = buffer_rdata[0];
  end

  // ===========================================================================
  // Core queues in dispatch order
  // ===========================================================================

  deseg_cb_t cbq_out;
  logic      cbq_out_valid;
  logic      cbq_out_ready;

  alm_deseg_order u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(entry_valid),
      .entry_ready(entry_ready),
      .entry      (entry),
      .order      (order),
      .cb_valid   (cbq_out_valid),
      .cb_ready   (cbq_out_ready),
      .cb         (cbq_out)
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
      .ram_core    (ram_core),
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
