// =============================================================================
// alm_uci_setup.sv : UCI section capture, hops and capacity checks
// =============================================================================

module alm_uci_setup
  import alm_pkg::*;
  import alm_job_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // descriptor capture
    input  logic                           capture,
    input  logic       [DESC_WORDS*32-1:0] desc_words,
    input  logic                           desc_skip,
    // job fields held by job setup
    input  logic       [        NRE_W-1:0] n_re,
    input  logic       [              1:0] layers_minus_1,
    input  logic       [              3:0] qm,
    input  logic                           tp_en,
    input  logic       [        MSC_W-1:0] tp_msc,
    // setup steps
    input  logic                           step_idle,
    input  logic                           step_decode,
    input  logic                           step_counts,
    input  logic                           step_scan,
    input  logic                           step_need,
    input  logic                           step_check,
    output logic                           scan_done,
    // results
    output logic                           uci_en,
    output logic                           error,
    output logic       [        NRE_W-1:0] n_re_sch,
    input  logic                           reject,
    output uci_param_t                     uci_param
);

  // ---------------------------------------------------------------------------
  // Section fields
  // ---------------------------------------------------------------------------

  logic [31:0] word[DESC_WORDS];

  always_comb begin
    for (int n = 0; n < DESC_WORDS; n++) begin
      word[n] = desc_words[32*n+:32];
    end
  end

  // All zero for a job without UCI
  logic                                 fh;
  logic [     SYMB_W-1:0]               n_symb;
  logic [            1:0]               ack_mode;
  logic [            1:0]               ack_kind;
  logic [            1:0]               csi1_kind;
  logic [            1:0]               csi2_kind;
  logic [    UCI_Q_W-1:0]               q_ack;
  logic [    UCI_Q_W-1:0]               q_rvd;
  logic [    UCI_Q_W-1:0]               q_csi1;
  logic [    UCI_Q_W-1:0]               q_csi2;
  logic [ AXI_ADDR_W-1:0]               uci_addr;
  logic [UCI_SYMBOLS-1:0][SYM_RE_W-1:0] sym_re;
  logic [UCI_SYMBOLS-1:0]               sym_dmrs;

  logic                                 uci_on;
  logic [            1:0]               uci_ack_mode;
  logic [           15:0]               symbol_entry [UCI_SYMBOLS];

  assign uci_on       = !desc_skip && word[UCI_WORD0][0];
  assign uci_ack_mode = word[UCI_WORD0][9:8];

  always_comb begin
    for (int l = 0; l < UCI_SYMBOLS; l++) begin
      symbol_entry[l] = word[UCI_WORD0+5+l/2][16*(l%2)+:16];
    end
  end

  // ACK_MODE 0 clears the HARQ-ACK fields and ACK_MODE 2 the reserved count.
  // Symbol entries from N_SYMB on are kept as zero.
  always_ff @(posedge clk) begin
    if (capture) begin
      uci_en    <= uci_on;
      fh        <= uci_on && word[UCI_WORD0][1];
      n_symb    <= uci_on ? word[UCI_WORD0][7:4] : '0;
      ack_mode  <= uci_on ? uci_ack_mode : '0;
      ack_kind  <= (uci_on && (uci_ack_mode != 2'd0)) ? word[UCI_WORD0][11:10] : '0;
      csi1_kind <= uci_on ? word[UCI_WORD0][13:12] : '0;
      csi2_kind <= uci_on ? word[UCI_WORD0][15:14] : '0;
      q_ack     <= (uci_on && (uci_ack_mode != 2'd0)) ? word[UCI_WORD0+1][15:0] : '0;
      q_rvd     <= (uci_on && (uci_ack_mode == 2'd1)) ? word[UCI_WORD0+1][31:16] : '0;
      q_csi1    <= uci_on ? word[UCI_WORD0+2][15:0] : '0;
      q_csi2    <= uci_on ? word[UCI_WORD0+2][31:16] : '0;
      uci_addr  <= uci_on ? {word[UCI_WORD0+4][7:0], word[UCI_WORD0+3]} : '0;
      for (int l = 0; l < UCI_SYMBOLS; l++) begin
        if (uci_on && (SYMB_W'(l) < word[UCI_WORD0][7:4])) begin
          sym_re[l]   <= symbol_entry[l][SYM_RE_W-1:0];
          sym_dmrs[l] <= symbol_entry[l][15];
        end else begin
          sym_re[l]   <= '0;
          sym_dmrs[l] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hops, start symbols and capacities
  // ---------------------------------------------------------------------------

  // Sums of up to three counts
  localparam int NeedW = UCI_Q_W + 2;

  logic     [      UCI_Q_W-1:0] q_a_total;
  logic     [      UCI_Q_W-1:0] q_d_total;
  logic     [       SYMB_W-1:0] first_stop;
  logic     [      UCI_Q_W-1:0] share_a;
  logic     [      UCI_Q_W-1:0] share_b;
  logic     [      UCI_Q_W-1:0] share_c;
  logic     [      UCI_Q_W-1:0] share_d;
  logic     [        NRE_W-1:0] uci_res;
  uci_hop_t [     UCI_HOPS-1:0] hop;
  logic     [       SYMB_W-1:0] scan_symbol;
  logic                         scan_valid;
  logic                         scan_hop;
  logic     [       SYMB_W-1:0] scan_index;
  logic     [     SYM_RE_W-1:0] scan_res;
  logic                         scan_dmrs;
  logic     [     SYM_RE_W-1:0] scan_pick_res;
  logic                         scan_pick_dmrs;
  logic     [     SYM_RE_W-1:0] scan_uci_res;
  logic     [        NRE_W-1:0] symbol_sum;
  logic     [     UCI_HOPS-1:0] seen_dmrs;
  logic     [     UCI_HOPS-1:0] ack_found;
  logic     [     UCI_HOPS-1:0] csi_found;
  logic     [        NRE_W-1:0] cap_ack        [UCI_HOPS];
  logic     [        NRE_W-1:0] cap_csi        [UCI_HOPS];
  logic     [        NeedW-1:0] need_b         [UCI_HOPS];
  logic     [        NeedW-1:0] need_c         [UCI_HOPS];
  logic     [ROW_SYMBOLS_W-1:0] ack_symbols;
  logic     [ROW_SYMBOLS_W-1:0] csi1_symbols;
  logic     [ROW_SYMBOLS_W-1:0] csi2_symbols;
  logic     [  UCI_BYTES_W-1:0] ack_bytes;
  logic     [  UCI_BYTES_W-1:0] csi1_bytes;
  logic     [  UCI_BYTES_W-1:0] csi2_bytes;

  // Q'_A is the reserved count with ACK_MODE 1 and the HARQ-ACK count with
  // ACK_MODE 2. The fields cleared at capture let an OR pick it.
  assign q_a_total = q_rvd | ((ack_mode == 2'd2) ? q_ack : '0);
  assign q_d_total = (ack_mode == 2'd1) ? q_ack : '0;

  // The first hop takes floor(Q' / 2) with FH and every RE without
  function automatic logic [UCI_Q_W-1:0] first_share(logic [UCI_Q_W-1:0] count, logic hopping);
    return hopping ? (count >> 1) : count;
  endfunction

  assign first_stop = fh ? (n_symb >> 1) : n_symb;
  assign share_a    = first_share(q_a_total, fh);
  assign share_b    = first_share(q_csi1, fh);
  assign share_c    = first_share(q_csi2, fh);
  assign share_d    = first_share(q_d_total, fh);

  always_comb begin
    scan_pick_res  = '0;
    scan_pick_dmrs = 1'b0;
    for (int l = 0; l < UCI_SYMBOLS; l++) begin
      if (scan_symbol == SYMB_W'(l)) begin
        scan_pick_res  = sym_re[l];
        scan_pick_dmrs = sym_dmrs[l];
      end
    end
  end

  assign scan_uci_res = scan_dmrs ? '0 : scan_res;
  assign scan_done    = (scan_symbol == n_symb);

  always_ff @(posedge clk) begin
    if (step_idle) begin
      error <= 1'b0;
    end

    // Field checks of the section
    if (step_decode) begin
      n_re_sch <= n_re;
      if (uci_en && ((n_symb == '0) || (n_symb > SYMB_W'(UCI_SYMBOLS)) || (ack_mode == 2'd3)
          || (ack_kind == 2'd3) || (csi1_kind == 2'd3) || (csi2_kind == 2'd3)
          || (uci_addr[4:0] != '0))) begin
        error <= 1'b1;
      end
    end

    // Hop bounds and per-hop counts. A start symbol stays at the hop's end
    // until the scan finds one.
    if (step_counts) begin
      hop[0].first <= '0;
      hop[0].stop  <= first_stop;
      hop[0].l_ack <= first_stop;
      hop[0].l_csi <= first_stop;
      hop[0].q_a   <= share_a;
      hop[0].q_b   <= share_b;
      hop[0].q_c   <= share_c;
      hop[0].q_d   <= share_d;
      hop[1].first <= first_stop;
      hop[1].stop  <= n_symb;
      hop[1].l_ack <= n_symb;
      hop[1].l_csi <= n_symb;
      hop[1].q_a   <= q_a_total - share_a;
      hop[1].q_b   <= q_csi1 - share_b;
      hop[1].q_c   <= q_csi2 - share_c;
      hop[1].q_d   <= q_d_total - share_d;
      for (int h = 0; h < UCI_HOPS; h++) begin
        cap_ack[h] <= '0;
        cap_csi[h] <= '0;
      end
      uci_res     <= q_csi1 + q_csi2 + ((ack_mode == 2'd2) ? q_ack : '0);
      scan_symbol <= '0;
      scan_valid  <= 1'b0;
      symbol_sum  <= '0;
      seen_dmrs   <= '0;
      ack_found   <= '0;
      csi_found   <= '0;
      if (q_d_total > q_a_total) begin
        error <= 1'b1;
      end
    end

    // One symbol per cycle, picked and then added to its hop
    if (step_scan) begin
      scan_symbol <= scan_symbol + 1'b1;
      scan_valid  <= (scan_symbol < n_symb);
      scan_index  <= scan_symbol;
      scan_hop    <= fh && (scan_symbol >= (n_symb >> 1));
      scan_res    <= scan_pick_res;
      scan_dmrs   <= scan_pick_dmrs;
      if (scan_valid) begin
        symbol_sum        <= symbol_sum + NRE_W'(scan_res);
        cap_csi[scan_hop] <= cap_csi[scan_hop] + NRE_W'(scan_uci_res);
        if (seen_dmrs[scan_hop]) begin
          cap_ack[scan_hop] <= cap_ack[scan_hop] + NRE_W'(scan_uci_res);
        end
        if (scan_dmrs) begin
          seen_dmrs[scan_hop] <= 1'b1;
        end
        if (!scan_dmrs && !csi_found[scan_hop]) begin
          csi_found[scan_hop] <= 1'b1;
          hop[scan_hop].l_csi <= scan_index;
        end
        if (!scan_dmrs && seen_dmrs[scan_hop] && !ack_found[scan_hop]) begin
          ack_found[scan_hop] <= 1'b1;
          hop[scan_hop].l_ack <= scan_index;
        end

        // A transform-precoded symbol is whole, and a DMRS symbol carries no data
        if (tp_en && (MSC_W'(scan_res) != (scan_dmrs ? '0 : tp_msc))) begin
          error <= 1'b1;
        end
      end
    end

    // REs each step needs in a hop, and the UL-SCH count
    if (step_need) begin
      for (int h = 0; h < UCI_HOPS; h++) begin
        need_b[h] <= NeedW'(hop[h].q_a) + NeedW'(hop[h].q_b);
        need_c[h] <= NeedW'(hop[h].q_b) + NeedW'(hop[h].q_c)
            + ((ack_mode == 2'd2) ? NeedW'(hop[h].q_a) : '0);
        if (hop[h].q_a > cap_ack[h]) begin
          error <= 1'b1;
        end
      end
      ack_symbols  <= times_layers(q_ack, layers_minus_1);
      csi1_symbols <= times_layers(q_csi1, layers_minus_1);
      csi2_symbols <= times_layers(q_csi2, layers_minus_1);
      if (symbol_sum != n_re) begin
        error <= 1'b1;
      end
    end

    if (step_check) begin
      for (int h = 0; h < UCI_HOPS; h++) begin
        if ((need_b[h] > NeedW'(cap_csi[h])) || (need_c[h] > NeedW'(cap_csi[h]))) begin
          error <= 1'b1;
        end
      end
      // A job that passes the checks places every UCI RE inside its hop
      // sums, so N_RE_SCH lies in [0, N_RE] and the sums may wrap.
      n_re_sch   <= n_re - uci_res;
      ack_bytes  <= UCI_BYTES_W'(times_qm(ack_symbols, qm));
      csi1_bytes <= UCI_BYTES_W'(times_qm(csi1_symbols, qm));
      csi2_bytes <= UCI_BYTES_W'(times_qm(csi2_symbols, qm));
    end
  end

  // ---------------------------------------------------------------------------
  // Store entry
  // ---------------------------------------------------------------------------

  // A rejected or written-off job keeps the descriptor fields, and N_RE_SCH
  // and the derived values are zero.
  always_comb begin
    uci_param                = '0;
    uci_param.reject         = reject;
    uci_param.n_re           = n_re;
    uci_param.layers_minus_1 = layers_minus_1;
    uci_param.qm             = qm;
    uci_param.uci_en         = uci_en;
    uci_param.fh             = fh;
    uci_param.n_symb         = n_symb;
    uci_param.ack_mode       = ack_mode_t'(ack_mode);
    uci_param.ack_kind       = uci_kind_t'(ack_kind);
    uci_param.csi1_kind      = uci_kind_t'(csi1_kind);
    uci_param.csi2_kind      = uci_kind_t'(csi2_kind);
    uci_param.uci_addr       = uci_addr;
    uci_param.sym_re         = sym_re;
    uci_param.sym_dmrs       = sym_dmrs;
    if (!reject) begin
      uci_param.n_re_sch = n_re_sch;
      if (uci_en) begin
        uci_param.hop        = hop;
        uci_param.ack_bytes  = ack_bytes;
        uci_param.csi1_bytes = csi1_bytes;
        uci_param.csi2_bytes = csi2_bytes;
      end
    end
  end

  // The section's registers are loaded by the setup steps and take no reset.
  // The reset port serves the bound checker.
  logic unused_reset;
  assign unused_reset = rst_n;

endmodule
