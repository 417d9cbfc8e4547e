// =============================================================================
// alm_pnr_regs.sv : register file with flat ports for layout
// =============================================================================

module alm_pnr_regs
  import alm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    // ring control
    output logic                   enable,
    output logic                   resume,
    output logic                   skip,
    output logic [ AXI_ADDR_W-1:7] ring_base,
    output logic [           15:0] ring_size,
    output logic [           15:0] ring_tail,
    output logic [           15:0] ring_head,
    input  logic                   head_load,
    input  logic [           15:0] head_value,
    input  logic                   head_locked,
    // job settings sampled at fetch
    output logic [     CLIP_W-1:0] llr_clip,
    output logic [   OFFSET_W-1:0] ms_offset,
    // abort command
    output logic                   abort_valid,
    output logic [           15:0] abort_index,
    output logic                   abort_all,
    // status and events
    input  logic                   reading,
    input  logic                   halted,
    input  logic [      SEQ_W-1:0] in_use,
    input  logic                   desc_error,
    input  logic                   retire_valid,
    input  logic                   retire_record_err,
    output logic                   irq
);

  alm_regs u_regs (.*);

endmodule
