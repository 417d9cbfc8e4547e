// =============================================================================
// alm_pnr_rr_bank.sv : every rate recovery bank with flat ports for layout
// =============================================================================

// Each bank accepts only its own group, so every bank is built. The banks
// share the row heads and the drain buffer, and the other ports are indexed
// by bank as in the rate recovery.
module alm_pnr_rr_bank
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic       [   MAX_ROWS-1:0]               head_valid,
    input  flush_t     [   MAX_ROWS-1:0]               head,
    input  logic       [      BUF_W-1:0]               drain_buffer,
    output logic       [LANE_GROUPS-1:0][MAX_ROWS-1:0] grant,
    output logic       [LANE_GROUPS-1:0]               rd,
    output logic       [LANE_GROUPS-1:0]               wr,
    output logic       [LANE_GROUPS-1:0][   BUF_W-1:0] rd_buffer,
    output logic       [LANE_GROUPS-1:0][   BUF_W-1:0] wr_buffer,
    output logic       [LANE_GROUPS-1:0][  WORD_W-1:0] rd_addr,
    output logic       [LANE_GROUPS-1:0][  WORD_W-1:0] wr_addr,
    output bank_word_t [LANE_GROUPS-1:0]               wdata,
    input  bank_word_t [LANE_GROUPS-1:0]               rdata,
    output logic       [LANE_GROUPS-1:0]               drain_busy
);

  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_bank
    alm_rr_bank #(
        .BANK(g)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .head_valid  (head_valid),
        .head        (head),
        .grant       (grant[g]),
        .rd          (rd[g]),
        .wr          (wr[g]),
        .rd_buffer   (rd_buffer[g]),
        .wr_buffer   (wr_buffer[g]),
        .rd_addr     (rd_addr[g]),
        .wr_addr     (wr_addr[g]),
        .wdata       (wdata[g]),
        .rdata       (rdata[g]),
        .drain_buffer(drain_buffer),
        .drain_busy  (drain_busy[g])
    );
  end

endmodule
