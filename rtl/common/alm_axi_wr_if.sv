// =============================================================================
// alm_axi_wr_if.sv : AXI4 write channels of one requester
// =============================================================================

interface alm_axi_wr_if
  import alm_pkg::*;
();

  logic                  aw_valid;
  logic                  aw_ready;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [AXI_LEN_W-1:0]  aw_len;

  logic                  w_valid;
  logic                  w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;

  logic                  b_valid;
  logic                  b_ready;
  logic [1:0]            b_resp;

  modport master(output aw_valid, input aw_ready, output aw_addr, output aw_len,
                 output w_valid, input w_ready, output w_data, output w_strb, output w_last,
                 input b_valid, output b_ready, input b_resp);
  modport slave(input aw_valid, output aw_ready, input aw_addr, input aw_len,
                input w_valid, output w_ready, input w_data, input w_strb, input w_last,
                output b_valid, input b_ready, output b_resp);

endinterface
