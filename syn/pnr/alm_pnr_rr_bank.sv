// =============================================================================
// alm_pnr_rr_bank.sv : one rate recovery bank with flat ports for layout
// =============================================================================

// Bank 0 stands for every bank, which differ only in the group they accept.
module alm_pnr_rr_bank
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [MAX_ROWS-1:0] head_valid,
    input  flush_t     [MAX_ROWS-1:0] head,
    output logic       [MAX_ROWS-1:0] grant,
    output logic                      rd,
    output logic                      wr,
    output logic       [   BUF_W-1:0] rd_buffer,
    output logic       [   BUF_W-1:0] wr_buffer,
    output logic       [  WORD_W-1:0] rd_addr,
    output logic       [  WORD_W-1:0] wr_addr,
    output bank_word_t                wdata,
    input  bank_word_t                rdata,
    input  logic       [   BUF_W-1:0] drain_buffer,
    output logic                      drain_busy
);

  alm_rr_bank #(.BANK(0)) u_bank (.*);

endmodule
