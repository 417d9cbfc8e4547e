// =============================================================================
// alm_pnr_tp_input.sv : deprecoder input side with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_tp_input
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    `ALM_PNR_SLOT_RD_READER_PORTS(slot_rd, tp_slot_t),
    `ALM_PNR_STREAM_SINK_PORTS(sym_in, sym_beat_t),
    input  logic                                   tp_idle,
    output logic                                   bypass_valid,
    output sym_beat_t                              bypass_data,
    input  logic                                   bypass_ready,
    input  logic                                   claim_ok,
    input  logic                 [   TP_BUF_W-1:0] claim_buffer,
    output logic                                   claim,
    output logic                                   write_valid,
    output logic                 [   TP_BUF_W-1:0] write_buffer,
    output logic                 [  TP_BANK_W-1:0] write_bank,
    output logic                 [  TP_ADDR_W-1:0] write_addr,
    output tp_point_t                              write_data,
    output logic                                   close,
    output job_tag_t                               close_job,
    output logic                 [  TP_SIZE_W-1:0] close_size,
    output tp_size_fields_t                        close_fields,
    output logic                 [    SCALE_W-1:0] close_scale,
    output logic                 [TP_FACTOR_W-1:0] close_factor,
    output logic                                   close_pad,
    output logic                                   close_last
);

  `ALM_PNR_SLOT_RD_READER_WIRES(slot_rd, tp_slot_t)
  `ALM_PNR_STREAM_SINK_WIRES(sym_in, sym_beat_t)

  alm_tp_input u_input (.*);

endmodule
