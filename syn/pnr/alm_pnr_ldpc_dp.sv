// =============================================================================
// alm_pnr_ldpc_dp.sv : decoder datapath with flat ports for layout
// =============================================================================

module alm_pnr_ldpc_dp
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [    ZC_W-1:0] zc,
    input logic [OFFSET_W-1:0] ms_offset,

    // posterior reads from the sequencer
    input logic     read_valid,
    input read_op_t read_op,

    // copy-in writes
    input logic                        copy_valid,
    input copy_op_t                    copy_op,
    input logic     [P-1:0][LLR_W-1:0] copy_llr,

    // posterior writes of the write phase
    output logic             write_valid,
    output logic [COL_W-1:0] write_column,

    // per-layer results, one cycle after the layer's last write
    output logic layer_done,
    output logic layer_parity_ok,
    output logic layer_sign_changed,

    // readout hard decisions
    output logic         readout_valid,
    output logic [P-1:0] readout_bits
);

  alm_ldpc_dp u_dp (.*);

endmodule
