// =============================================================================
// alm_job_setup_sva.sv : layer count, CB size and stride checks for job setup
// =============================================================================

module alm_job_setup_sva
  import alm_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           desc_valid,
    input logic                           desc_ready,
    input logic       [DESC_WORDS*32-1:0] desc_words,
    input logic                           desc_skip,
    input job_param_t                     desc,
    input logic                           slot_write,
    input job_param_t                     slot_param,
    input uci_param_t                     uci_param,
    input logic                           e1_wide
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ---------------------------------------------------------------------------
  // Sizes of the written job
  // ---------------------------------------------------------------------------

  localparam int SizeW = 32;

  logic             accepted;
  logic [SizeW-1:0] per_re;
  logic [SizeW-1:0] cbs;
  logic [SizeW-1:0] cbs_e0;
  logic [SizeW-1:0] e0;
  logic [SizeW-1:0] e1;
  logic [SizeW-1:0] codeword;
  logic [SizeW-1:0] line_bytes;
  logic [SizeW-1:0] cb_bytes;

  assign accepted = slot_write && !slot_param.param_err && !slot_param.no_record;
  assign per_re   = SizeW'(slot_param.qm) * (SizeW'(slot_param.layers_minus_1) + 1);
  assign cbs      = SizeW'(slot_param.c);
  assign cbs_e0   = SizeW'(slot_param.first_e1);
  assign e0       = SizeW'(slot_param.e0);
  assign e1       = SizeW'(slot_param.e1);
  assign codeword = per_re * SizeW'(uci_param.n_re_sch);

  always_comb begin
    case (slot_param.sb_fmt)
      SB_FMT_6: line_bytes = 24;
      SB_FMT_4: line_bytes = 16;
      default:  line_bytes = 32;
    endcase
  end

  assign cb_bytes = (slot_param.bg2 ? 50 : 66) * SizeW'(slot_param.groups) * line_bytes;

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Layer count from bits 17 and 23 of word 1
  // ---------------------------------------------------------------------------

  a_layers_loaded : assert property (desc_valid && desc_ready && !desc_skip
                                     |=> desc.layers_minus_1 == $past({desc_words[32+23], desc_words[32+17]}));

  // ---------------------------------------------------------------------------
  // E0 and E1 are whole REs and add up to G
  // ---------------------------------------------------------------------------

  a_cb_count      : assert property (accepted |-> (cbs >= 1) && (cbs <= SizeW'(CB_MAX)));
  a_e0_whole_res  : assert property (accepted |-> (e0 != '0) && (e0 % per_re == '0));
  a_e1_step       : assert property (accepted |-> (e1 == e0) || (e1 == e0 + per_re));
  a_e_sum         : assert property (accepted |-> e0 * cbs_e0 + e1 * (cbs - cbs_e0) == codeword);
  a_e1_combine    : assert property (accepted |-> e1 <= 15 * SizeW'(slot_param.ncb_free));
  a_e1_wide       : assert property (slot_write && e1_wide && !slot_param.no_record
                                     |-> slot_param.param_err);
  a_row_offsets   : assert property (accepted
                                     |-> (SizeW'(slot_param.row_off0)
                                          == (e0 / SizeW'(slot_param.qm)) % SizeW'(slot_param.ncb_free))
                                         && (SizeW'(slot_param.row_off1)
                                          == (e1 / SizeW'(slot_param.qm)) % SizeW'(slot_param.ncb_free)));

  c_one_layer     : cover property (accepted && (slot_param.layers_minus_1 == 2'd0));
  c_two_layers    : cover property (accepted && (slot_param.layers_minus_1 == 2'd1));
  c_three_layers  : cover property (accepted && (slot_param.layers_minus_1 == 2'd2) && (e0 != e1));
  c_four_layers   : cover property (accepted && (slot_param.layers_minus_1 == 2'd3) && (e0 != e1));
  c_cb_max        : cover property (accepted && (cbs == SizeW'(CB_MAX)));
  c_e1_wide       : cover property (slot_write && e1_wide && !slot_param.no_record);

  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Soft-buffer format, shift and CB stride
  // ---------------------------------------------------------------------------

  // verilog_format: off

  a_sb_loaded    : assert property (desc_valid && desc_ready && !desc_skip
                                    |=> desc.sb_fmt == $past(desc_words[64+25:64+24])
                                        && desc.sb_shift == $past(desc_words[64+27:64+26]));
  a_sb_bad_fmt   : assert property (slot_write && !slot_param.no_record
                                    && (slot_param.sb_fmt == SB_FMT_BAD)
                                    |-> slot_param.param_err);
  a_cb_stride    : assert property (accepted
                                    |-> SizeW'(slot_param.cb_stride) == (cb_bytes + 511) / 512 * 512);

  c_sb_fmt_6     : cover property (accepted && (slot_param.sb_fmt == SB_FMT_6));
  c_sb_fmt_4     : cover property (accepted && (slot_param.sb_fmt == SB_FMT_4));
  c_sb_bad_fmt   : cover property (slot_write && !slot_param.no_record
                                   && (slot_param.sb_fmt == SB_FMT_BAD));

  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Transform precoding and pi/2-BPSK
  // ---------------------------------------------------------------------------

  localparam int Word1 = 32;
  localparam int Word13 = 13 * 32;

  logic [2:0] mod_read;
  logic [3:0] qm_read;
  logic       tp_whole;

  assign mod_read = desc_words[Word1+26:Word1+24];
  assign qm_read  = (mod_read == 3'd0) ? 4'd1 : {mod_read, 1'b0};
  assign tp_whole = (slot_param.tp_mrb != '0)
                 && (SizeW'(slot_param.n_re) % (12 * SizeW'(slot_param.tp_mrb)) == '0);

  // verilog_format: off

  a_tp_loaded    : assert property (desc_valid && desc_ready && !desc_skip
                                    |=> desc.tp_en == $past(desc_words[Word13+16])
                                        && desc.tp_mrb == $past(desc_words[Word13+TP_MRB_W-1:Word13])
                                        && desc.qm == $past(qm_read));
  a_bpsk_tp      : assert property (accepted && (slot_param.qm == 4'd1) |-> slot_param.tp_en);
  a_tp_one_layer : assert property (accepted && slot_param.tp_en |-> slot_param.layers_minus_1 == '0);
  a_tp_whole     : assert property (accepted && slot_param.tp_en |-> tp_whole);
  a_tp_size      : assert property (accepted && slot_param.tp_en
                                    |-> slot_param.tp_size < TP_SIZE_W'(TP_SIZES)
                                        && SizeW'(alm_tp_table_pkg::TP_SIZE_MSC[slot_param.tp_size])
                                           == 12 * SizeW'(slot_param.tp_mrb));
  a_tp_size_off  : assert property (slot_write && !(accepted && slot_param.tp_en)
                                    |-> slot_param.tp_size == '0);

  c_bpsk         : cover property (accepted && (slot_param.qm == 4'd1) && (cbs > 1));
  c_tp_qam       : cover property (accepted && slot_param.tp_en && (slot_param.qm == 4'd8));
  c_tp_largest   : cover property (accepted && slot_param.tp_en
                                   && (slot_param.tp_size == TP_SIZE_W'(TP_SIZES - 1)));
  c_tp_rejected  : cover property (slot_write && slot_param.param_err && slot_param.tp_en);

  // verilog_format: on

  // ---------------------------------------------------------------------------
  // UCI store entry written with the slot
  // ---------------------------------------------------------------------------

  // verilog_format: off

  a_uci_reject   : assert property (slot_write
                                    |-> uci_param.reject == (slot_param.param_err || slot_param.no_record));

  c_uci_rejected : cover property (slot_write && uci_param.uci_en && slot_param.param_err);

  // verilog_format: on

endmodule
