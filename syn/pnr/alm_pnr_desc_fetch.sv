// =============================================================================
// alm_pnr_desc_fetch.sv : descriptor fetch with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_desc_fetch
  import alm_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // registers
    input  logic                                    enable,
    input  logic                                    resume,
    input  logic                                    skip,
    input  logic                [   AXI_ADDR_W-1:7] ring_base,
    input  logic                [             15:0] ring_size,
    input  logic                [             15:0] ring_tail,
    input  logic                [             15:0] ring_head,
    output logic                                    head_load,
    output logic                [             15:0] head_value,
    output logic                                    head_locked,
    input  logic                [       CLIP_W-1:0] llr_clip,
    input  logic                [     OFFSET_W-1:0] ms_offset,
    output logic                                    halted,
    output logic                                    reading,
    output logic                                    desc_error,
    // slot allocation
    input  logic                                    slot_free,
    output logic                                    alloc,
    output logic                [             15:0] alloc_index,
    // descriptor reads
    `ALM_PNR_AXI_RD_MASTER_PORTS(desc_rd),
    // fetched descriptor to setup
    output logic                                    desc_valid,
    input  logic                                    desc_ready,
    output logic                [DESC_WORDS*32-1:0] desc_words,
    output logic                [             15:0] desc_index,
    output logic                                    desc_skip,
    output logic                [       CLIP_W-1:0] desc_llr_clip,
    output logic                [     OFFSET_W-1:0] desc_ms_offset
);

  `ALM_PNR_AXI_RD_MASTER_WIRES(desc_rd)

  alm_desc_fetch u_desc_fetch (.*);

endmodule
