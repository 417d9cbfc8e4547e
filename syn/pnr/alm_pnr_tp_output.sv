// =============================================================================
// alm_pnr_tp_output.sv : deprecoder output side with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_tp_output
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  bypass_valid,
    input  sym_beat_t                             bypass_data,
    output logic                                  bypass_ready,
    input  logic                                  ready_ok,
    input  logic                [   TP_BUF_W-1:0] ready_buffer,
    input  job_tag_t                              ready_job,
    input  tp_size_fields_t                       ready_fields,
    input  logic                [    SCALE_W-1:0] ready_scale,
    input  logic                [TP_FACTOR_W-1:0] ready_factor,
    input  logic                                  ready_pad,
    input  logic                                  ready_last,
    input  logic                                  ready_sat,
    output logic                                  out_claim,
    output logic                                  out_release,
    output logic                [   TP_BUF_W-1:0] release_buffer,
    output logic                                  read_valid,
    output logic                [   TP_BUF_W-1:0] read_buffer,
    output logic                [  TP_BANK_W-1:0] read_bank,
    output logic                [  TP_ADDR_W-1:0] read_addr,
    input  tp_point_t                             read_data,
    input  logic                                  all_free,
    output logic                                  tp_idle,
    `ALM_PNR_STREAM_SOURCE_PORTS(sym_out, sym_beat_t),
    `ALM_PNR_FLAG_SOURCE_PORTS(flag)
);

  `ALM_PNR_STREAM_SOURCE_WIRES(sym_out, sym_beat_t)
  `ALM_PNR_FLAG_SOURCE_WIRES(flag)

  alm_tp_output u_output (.*);

endmodule
