// =============================================================================
// alm_deseg_unpack.sv : CB bit buffer reader, 64-bit data chunks
// =============================================================================

module alm_deseg_unpack
  import alm_pkg::*;
  import alm_out_pkg::*;
#(
    localparam int ColumnW = (P > CHUNK_W) ? P : CHUNK_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // CB queue head and its job geometry
    input  logic                          cb_valid,
    output logic                          cb_ready,
    input  deseg_cb_t                     cb,
    input  logic         [      ZC_W-1:0] cb_zc,
    input  logic         [       K_W-1:0] cb_data_bits,
    // bit buffer read port of the CB's core
    output logic                          ram_re,
    output logic         [    CORE_W-1:0] ram_core,
    output logic         [BIT_BUF_AW-1:0] ram_raddr,
    input  logic         [         P-1:0] ram_rdata,
    // half of the bit buffer handed back, of core ram_core
    output logic                          release_half,
    // chunks
    output logic                          chunk_valid,
    input  logic                          chunk_ready,
    output deseg_chunk_t                  chunk
);

  // ===========================================================================
  // Current CB
  // ===========================================================================

  logic                        active;
  deseg_cb_t                   cb_q;
  logic      [       ZC_W-1:0] zc_q;
  logic      [        K_W-1:0] cb_left;
  logic      [            4:0] col_index;
  logic                        read_pending;
  logic      [    ColumnW-1:0] column_q;
  logic      [        K_W-1:0] column_left;

  logic                        start;
  logic                        fire;
  logic                        column_done;
  logic                        cb_done;
  logic                        read_next;
  logic      [CHUNK_CNT_W-1:0] count;
  logic      [    CHUNK_W-1:0] count_mask;
  logic      [        K_W-1:0] load_bits;

  assign cb_ready    = !active;
  assign start       = cb_valid && !active;

  assign chunk_valid = active && (column_left != '0);
  assign fire        = chunk_valid && chunk_ready;
  assign column_done = (column_left <= K_W'(CHUNK_W));
  assign cb_done     = column_done && (cb_left == '0);
  assign read_next   = fire && column_done && (cb_left != '0);

  assign count       = column_done ? CHUNK_CNT_W'(column_left) : CHUNK_CNT_W'(CHUNK_W);
  assign count_mask  = (count == CHUNK_CNT_W'(CHUNK_W)) ? '1 : ((CHUNK_W'(1) << count) - 1'b1);
  assign load_bits   = (cb_left > K_W'(zc_q)) ? K_W'(zc_q) : cb_left;

  // ===========================================================================
  // Bit buffer reads
  // ===========================================================================

  logic [BIT_BUF_AW-1:0] half_base;
  logic [BIT_BUF_AW-1:0] start_base;

  assign half_base  = cb_q.half ? BIT_BUF_AW'(CB_COLS_MAX) : '0;
  assign start_base = cb.half ? BIT_BUF_AW'(CB_COLS_MAX) : '0;

  assign ram_re     = (start && !cb.skip) || read_next;
  assign ram_core   = start ? cb.core : cb_q.core;
  assign ram_raddr  = start ? start_base : (half_base + BIT_BUF_AW'(col_index));

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      read_pending <= 1'b0;
      column_left  <= '0;
      cb_left      <= '0;
      col_index    <= '0;
    end else begin
      if (start) begin
        active       <= 1'b1;
        read_pending <= !cb.skip;
        col_index    <= 5'd1;
        column_left  <= cb.skip ? cb_data_bits : '0;
        cb_left      <= cb.skip ? '0 : cb_data_bits;
      end else if (read_pending) begin
        read_pending <= 1'b0;
        column_left  <= load_bits;
        cb_left      <= cb_left - load_bits;
      end else if (fire) begin
        if (column_done) begin
          column_left <= '0;
          if (cb_done) begin
            active <= 1'b0;
          end else begin
            read_pending <= 1'b1;
            col_index    <= col_index + 1'b1;
          end
        end else begin
          column_left <= column_left - K_W'(CHUNK_W);
        end
      end
    end
  end

  // A column never needs a second chunk when it fits in one
  logic [ColumnW-1:0] column_rest;

  if (ColumnW > CHUNK_W) begin : g_wide
    assign column_rest = {{CHUNK_W{1'b0}}, column_q[ColumnW-1:CHUNK_W]};
  end else begin : g_narrow
    assign column_rest = '0;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cb_q <= cb;
      zc_q <= cb_zc;
    end
    if (start) begin
      column_q <= '0;
    end else if (read_pending) begin
      column_q <= ColumnW'(ram_rdata);
    end else if (fire && !column_done) begin
      column_q <= column_rest;
    end
  end

  assign release_half = fire && cb_done && !cb_q.skip;

  // ===========================================================================
  // Chunk
  // ===========================================================================

  always_comb begin
    chunk            = '0;
    chunk.job        = cb_q.job;
    chunk.cb         = cb_q.cb;
    chunk.bits       = column_q[CHUNK_W-1:0] & count_mask;
    chunk.count      = count;
    chunk.cb_end     = cb_done;
    chunk.job_end    = cb_done && cb_q.last_cb;
    chunk.skip       = cb_q.skip;
    chunk.crc_ok     = cb_q.crc_ok && !cb_q.skip;
    chunk.iterations = cb_q.iterations;
  end

endmodule
