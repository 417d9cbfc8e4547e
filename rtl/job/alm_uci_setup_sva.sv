// =============================================================================
// alm_uci_setup_sva.sv : UCI hop, capacity and byte count checks
// =============================================================================

module alm_uci_setup_sva
  import alm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       step_idle,
    input logic       step_decode,
    input logic       step_counts,
    input logic       step_scan,
    input logic       step_need,
    input logic       step_check,
    input uci_param_t uci_param
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  // The section is complete after the decode step for a job without UCI and
  // after the check step for one with UCI. Its registers then hold until the
  // next descriptor, so every cycle up to the next idle step stands for the
  // slot write.
  logic complete;

  always_ff @(posedge clk) begin
    if (!rst_n || step_idle) begin
      complete <= 1'b0;
    end else if (step_decode) begin
      complete <= !uci_param.uci_en;
    end else if (step_check) begin
      complete <= 1'b1;
    end
  end

  // verilog_format: off

  a_one_step : assert property ($onehot0({step_idle, step_decode, step_counts, step_scan,
                                          step_need, step_check}));

  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Section of an accepted job
  // ---------------------------------------------------------------------------

  localparam int SizeW = 32;

  logic             accepted;
  logic             with_uci;
  logic             full_ack;
  logic [SizeW-1:0] per_re;
  logic [SizeW-1:0] symbol_sum;
  logic [SizeW-1:0] total_a;
  logic [SizeW-1:0] total_b;
  logic [SizeW-1:0] total_c;
  logic [SizeW-1:0] total_d;
  logic             hops_ordered;
  logic             hop_counts_fit;

  assign accepted = complete && !uci_param.reject;
  assign with_uci = accepted && uci_param.uci_en;
  assign full_ack = (uci_param.ack_mode == ACK_MODE_FULL);
  assign per_re   = SizeW'(uci_param.qm) * (SizeW'(uci_param.layers_minus_1) + 1);
  assign total_a  = SizeW'(uci_param.hop[0].q_a) + SizeW'(uci_param.hop[1].q_a);
  assign total_b  = SizeW'(uci_param.hop[0].q_b) + SizeW'(uci_param.hop[1].q_b);
  assign total_c  = SizeW'(uci_param.hop[0].q_c) + SizeW'(uci_param.hop[1].q_c);
  assign total_d  = SizeW'(uci_param.hop[0].q_d) + SizeW'(uci_param.hop[1].q_d);

  always_comb begin
    symbol_sum = '0;
    for (int l = 0; l < UCI_SYMBOLS; l++) begin
      symbol_sum += SizeW'(uci_param.sym_re[l]);
    end
  end

  // Hops tile [0, N_SYMB), and each start symbol lies in its own hop
  always_comb begin
    hops_ordered = (uci_param.hop[0].first == '0) && (uci_param.hop[1].stop == uci_param.n_symb)
        && (uci_param.hop[0].stop == uci_param.hop[1].first);
    hop_counts_fit = 1'b1;
    for (int h = 0; h < UCI_HOPS; h++) begin
      hops_ordered = hops_ordered && (uci_param.hop[h].first <= uci_param.hop[h].stop)
          && (uci_param.hop[h].first <= uci_param.hop[h].l_csi)
          && (uci_param.hop[h].l_csi <= uci_param.hop[h].l_ack)
          && (uci_param.hop[h].l_ack <= uci_param.hop[h].stop);
      hop_counts_fit = hop_counts_fit && (uci_param.hop[h].q_d <= uci_param.hop[h].q_a)
          && ((uci_param.hop[h].first != uci_param.hop[h].stop)
              || ({uci_param.hop[h].q_a, uci_param.hop[h].q_b, uci_param.hop[h].q_c} == '0));
    end
  end

  // verilog_format: off

  a_uci_off_keeps_n_re : assert property (accepted && !uci_param.uci_en
                                          |-> uci_param.n_re_sch == uci_param.n_re);
  a_uci_symbols_add_up : assert property (with_uci |-> symbol_sum == SizeW'(uci_param.n_re));
  a_uci_hops_ordered   : assert property (with_uci |-> hops_ordered && hop_counts_fit);
  a_uci_one_hop        : assert property (with_uci && !uci_param.fh
                                          |-> uci_param.hop[1].first == uci_param.hop[1].stop);
  a_uci_n_re_sch       : assert property (with_uci
                                          |-> SizeW'(uci_param.n_re_sch) + total_b + total_c
                                              + (full_ack ? total_a : '0)
                                              == SizeW'(uci_param.n_re));
  a_uci_bytes          : assert property (with_uci
                                          |-> (SizeW'(uci_param.csi1_bytes) == per_re * total_b)
                                              && (SizeW'(uci_param.csi2_bytes) == per_re * total_c)
                                              && (SizeW'(uci_param.ack_bytes)
                                                  == per_re * (full_ack ? total_a : total_d)));

  c_uci_hopping        : cover property (with_uci && uci_param.fh);
  c_uci_reserved       : cover property (with_uci && (uci_param.ack_mode == ACK_MODE_RESERVED)
                                         && (total_d != '0));
  c_uci_full_ack       : cover property (with_uci && full_ack);

  // verilog_format: on

endmodule
