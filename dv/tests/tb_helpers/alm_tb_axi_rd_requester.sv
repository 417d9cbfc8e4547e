// =============================================================================
// alm_tb_axi_rd_requester.sv : flat ports of one read requester
// =============================================================================

module alm_tb_axi_rd_requester
  import alm_pkg::*;
(
    input  logic                  ar_valid,
    output logic                  ar_ready,
    input  logic [AXI_ADDR_W-1:0] ar_addr,
    input  logic [ AXI_LEN_W-1:0] ar_len,
    output logic                  r_valid,
    input  logic                  r_ready,
    output logic [AXI_DATA_W-1:0] r_data,
    output logic [           1:0] r_resp,
    output logic                  r_last,
    alm_axi_rd_if.master          port
);

  assign port.ar_valid = ar_valid;
  assign port.ar_addr  = ar_addr;
  assign port.ar_len   = ar_len;
  assign ar_ready      = port.ar_ready;

  assign r_valid       = port.r_valid;
  assign r_data        = port.r_data;
  assign r_resp        = port.r_resp;
  assign r_last        = port.r_last;
  assign port.r_ready  = r_ready;

endmodule
