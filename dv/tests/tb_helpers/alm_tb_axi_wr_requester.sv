// =============================================================================
// alm_tb_axi_wr_requester.sv : flat ports of one write requester
// =============================================================================

module alm_tb_axi_wr_requester
  import alm_pkg::*;
(
    input  logic                  aw_valid,
    output logic                  aw_ready,
    input  logic [AXI_ADDR_W-1:0] aw_addr,
    input  logic [ AXI_LEN_W-1:0] aw_len,
    input  logic                  w_valid,
    output logic                  w_ready,
    input  logic [AXI_DATA_W-1:0] w_data,
    input  logic [AXI_STRB_W-1:0] w_strb,
    input  logic                  w_last,
    output logic                  b_valid,
    input  logic                  b_ready,
    output logic [           1:0] b_resp,
    alm_axi_wr_if.master          port
);

  assign port.aw_valid = aw_valid;
  assign port.aw_addr  = aw_addr;
  assign port.aw_len   = aw_len;
  assign aw_ready      = port.aw_ready;

  assign port.w_valid  = w_valid;
  assign port.w_data   = w_data;
  assign port.w_strb   = w_strb;
  assign port.w_last   = w_last;
  assign w_ready       = port.w_ready;

  assign b_valid       = port.b_valid;
  assign b_resp        = port.b_resp;
  assign port.b_ready  = b_ready;

endmodule
