// =============================================================================
// alm_pnr_ldpc_seq.sv : decoder sequencer with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_ldpc_seq
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
#(
    parameter int DEC_COL_LATENCY = CORE_COL_LATENCY
) (
    input logic clk,
    input logic rst_n,

    `ALM_PNR_SLOTS_READER_PORTS(slots),

    `ALM_PNR_SLOT_RD_READER_PORTS(slot_rd, ldpc_slot_t),
    `ALM_PNR_STREAM_SINK_PORTS(dec_token, cb_token_t),

    // CB buffer columns
    output logic             col_req,
    output logic [BUF_W-1:0] col_req_buffer,
    output logic [COL_W-1:0] col_req_column,
    input  logic             col_rsp_valid,
    output logic             release_valid,
    output logic [BUF_W-1:0] release_buffer,

    // datapath
    output logic     [    ZC_W-1:0] zc,
    output logic     [OFFSET_W-1:0] ms_offset,
    output logic                    read_valid,
    output read_op_t                read_op,
    output logic                    copy_valid,
    output copy_op_t                copy_op,
    input  logic                    write_valid,
    input  logic     [   COL_W-1:0] write_column,
    input  logic                    layer_done,
    input  logic                    layer_parity_ok,
    input  logic                    layer_sign_changed,
    input  logic                    readout_valid,
    input  logic     [       P-1:0] readout_bits,

    // readout
    output logic        ro_col_valid,
    input  logic        ro_col_ready,
    output dec_column_t ro_col,
    input  logic        ro_crc_valid,
    input  logic        ro_crc_pass,
    output logic        ro_done_valid,
    input  logic        ro_done_ready,
    output dec_done_t   ro_done
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(slot_rd, ldpc_slot_t)
  `ALM_PNR_STREAM_SINK_WIRES(dec_token, cb_token_t)

  alm_ldpc_seq #(
      .DEC_COL_LATENCY(DEC_COL_LATENCY)
  ) u_seq (.*);

endmodule
