// =============================================================================
// alm_pnr_tp_buffers.sv : deprecoder symbol buffers with flat ports for layout
// =============================================================================

module alm_pnr_tp_buffers
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    output logic                                             claim_ok,
    output logic            [   TP_BUF_W-1:0]                claim_buffer,
    input  logic                                             claim,
    input  logic                                             write_valid,
    input  logic            [   TP_BUF_W-1:0]                write_buffer,
    input  logic            [  TP_BANK_W-1:0]                write_bank,
    input  logic            [  TP_ADDR_W-1:0]                write_addr,
    input  tp_point_t                                        write_data,
    input  logic                                             close,
    input  job_tag_t                                         close_job,
    input  logic            [  TP_SIZE_W-1:0]                close_size,
    input  tp_size_fields_t                                  close_fields,
    input  logic            [    SCALE_W-1:0]                close_scale,
    input  logic            [TP_FACTOR_W-1:0]                close_factor,
    input  logic                                             close_pad,
    input  logic                                             close_last,
    output logic                                             engine_start,
    output logic            [  TP_SIZE_W-1:0]                engine_size,
    input  logic                                             engine_busy,
    input  logic                                             engine_done,
    input  logic                                             engine_done_sat,
    input  logic            [   TP_BANKS-1:0]                engine_rd_en,
    input  logic            [   TP_BANKS-1:0][TP_ADDR_W-1:0] engine_rd_addr,
    output tp_point_t       [   TP_BANKS-1:0]                engine_rd_data,
    input  logic            [   TP_BANKS-1:0]                engine_wr_en,
    input  logic            [   TP_BANKS-1:0][TP_ADDR_W-1:0] engine_wr_addr,
    input  tp_point_t       [   TP_BANKS-1:0]                engine_wr_data,
    output logic                                             ready_ok,
    output logic            [   TP_BUF_W-1:0]                ready_buffer,
    output job_tag_t                                         ready_job,
    output tp_size_fields_t                                  ready_fields,
    output logic            [    SCALE_W-1:0]                ready_scale,
    output logic            [TP_FACTOR_W-1:0]                ready_factor,
    output logic                                             ready_pad,
    output logic                                             ready_last,
    output logic                                             ready_sat,
    input  logic                                             out_claim,
    input  logic                                             out_release,
    input  logic            [   TP_BUF_W-1:0]                release_buffer,
    input  logic                                             read_valid,
    input  logic            [   TP_BUF_W-1:0]                read_buffer,
    input  logic            [  TP_BANK_W-1:0]                read_bank,
    input  logic            [  TP_ADDR_W-1:0]                read_addr,
    output tp_point_t                                        read_data,
    output logic                                             all_free
);

  alm_tp_buffers u_buffers (.*);

endmodule
