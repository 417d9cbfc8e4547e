// =============================================================================
// alm_axi_rd_if.sv : AXI4 read channels of one requester
// =============================================================================

interface alm_axi_rd_if
  import alm_pkg::*;
();

  logic                  ar_valid;
  logic                  ar_ready;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [AXI_LEN_W-1:0]  ar_len;

  logic                  r_valid;
  logic                  r_ready;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0]            r_resp;
  logic                  r_last;

  modport master(output ar_valid, input ar_ready, output ar_addr, output ar_len,
                 input r_valid, output r_ready, input r_data, input r_resp, input r_last);
  modport slave(input ar_valid, output ar_ready, input ar_addr, input ar_len,
                output r_valid, input r_ready, output r_data, output r_resp, output r_last);

endinterface
