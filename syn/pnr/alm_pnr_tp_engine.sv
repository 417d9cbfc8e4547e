// =============================================================================
// alm_pnr_tp_engine.sv : deprecoder engine with flat ports for layout
// =============================================================================

module alm_pnr_tp_engine
  import alm_pkg::*;
  import alm_tp_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic      [TP_SIZE_W-1:0]                start_size,
    output logic                                     busy,
    output logic                                     done,
    output logic                                     done_sat,
    output logic      [ TP_BANKS-1:0]                rd_en,
    output logic      [ TP_BANKS-1:0][TP_ADDR_W-1:0] rd_addr,
    input  tp_point_t [ TP_BANKS-1:0]                rd_data,
    output logic      [ TP_BANKS-1:0]                wr_en,
    output logic      [ TP_BANKS-1:0][TP_ADDR_W-1:0] wr_addr,
    output tp_point_t [ TP_BANKS-1:0]                wr_data
);

  alm_tp_engine u_engine (.*);

endmodule
