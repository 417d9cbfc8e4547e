// =============================================================================
// alm_job_setup.sv : per-job parameter derivation and checks
// =============================================================================

module alm_job_setup
  import alm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // fetched descriptor
    input  logic                           desc_valid,
    output logic                           desc_ready,
    input  logic       [DESC_WORDS*32-1:0] desc_words,
    input  logic       [             15:0] desc_index,
    input  logic                           desc_skip,
    input  logic       [       CLIP_W-1:0] desc_llr_clip,
    input  logic       [     OFFSET_W-1:0] desc_ms_offset,
    // HARQ classification
    output logic                           classify_valid,
    output logic       [        CTX_W-1:0] classify_ctx,
    output logic                           classify_new_ctx,
    output logic       [             15:0] classify_rnti,
    output logic                           classify_ndi,
    output logic                           classify_bg2,
    output logic       [         ZC_W-1:0] classify_zc,
    output logic       [     CB_CNT_W-1:0] classify_c,
    output logic       [        NCB_W-1:0] classify_ncb,
    output logic       [        COL_W-1:0] classify_hw,
    input  logic                           classify_done,
    input  logic                           classify_retx,
    input  logic                           classify_lost,
    input  logic       [        COL_W-1:0] classify_hw_old,
    input  logic       [        COL_W-1:0] classify_hw_new,
    // slot write
    output logic                           slot_write,
    output job_param_t                     slot_param,
    output uci_param_t                     uci_param
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int DividendWidth = 26;
  localparam int DivisorWidth = 15;

  // E / Qm reaches 4 * 65535 and E 32 * 65535 before the E1 check rejects it
  localparam int RowSymbolsW = NRE_W + 2;
  localparam int LlrsW = RowSymbolsW + 3;

  localparam logic [TBS_W-1:0] TbsCrc24Above = TBS_W'(3824);


  // Lifting sets of TS 38.212 table 5.3.2-1: Zc = a * 2^j
  function automatic logic [3:0] lifting_set(logic [ZC_W-1:0] zc);
    logic [ZC_W-1:0] odd;
    logic [ZC_W-1:0] limit;
    logic [     2:0] set;
    odd = zc;
    for (int j = 0; j < ZC_W - 1; j++) begin
      if (odd != '0 && !odd[0]) begin
        odd = odd >> 1;
      end
    end
    unique case (odd)
      9'd1: begin
        set   = 3'd0;
        limit = 9'd256;
      end
      9'd3: begin
        set   = 3'd1;
        limit = 9'd384;
      end
      9'd5: begin
        set   = 3'd2;
        limit = 9'd320;
      end
      9'd7: begin
        set   = 3'd3;
        limit = 9'd224;
      end
      9'd9: begin
        set   = 3'd4;
        limit = 9'd288;
      end
      9'd11: begin
        set   = 3'd5;
        limit = 9'd352;
      end
      9'd13: begin
        set   = 3'd6;
        limit = 9'd208;
      end
      9'd15: begin
        set   = 3'd7;
        limit = 9'd240;
      end
      default: begin
        set   = 3'd0;
        limit = 9'd0;
      end
    endcase
    return {(zc >= 9'd2) && (zc <= limit), set};
  endfunction

  // Redundancy version starting points, numerators of k0
  function automatic logic [5:0] k0_numerator(logic bg2, logic [1:0] rv);
    unique case ({
      bg2, rv
    })
      3'b001:  return 6'd17;
      3'b010:  return 6'd33;
      3'b011:  return 6'd56;
      3'b101:  return 6'd13;
      3'b110:  return 6'd25;
      3'b111:  return 6'd43;
      default: return 6'd0;
    endcase
  endfunction

  // NL * count by one add and a shift, NL being 1 to 4
  function automatic logic [RowSymbolsW-1:0] times_layers(logic [NRE_W-1:0] count,
                                                          logic [1:0] layers_minus_1);
    unique case (layers_minus_1)
      2'd1:    return RowSymbolsW'(count) << 1;
      2'd2:    return RowSymbolsW'(count) + (RowSymbolsW'(count) << 1);
      2'd3:    return RowSymbolsW'(count) << 2;
      default: return RowSymbolsW'(count);
    endcase
  endfunction

  // Qm * symbols by one add and shifts, Qm being 2, 4, 6 or 8
  function automatic logic [LlrsW-1:0] times_qm(logic [RowSymbolsW-1:0] symbols, logic [3:0] qm);
    logic [LlrsW-1:0] times_half_qm;
    unique case (qm)
      4'd4:    times_half_qm = LlrsW'(symbols) << 1;
      4'd6:    times_half_qm = LlrsW'(symbols) + (LlrsW'(symbols) << 1);
      4'd8:    times_half_qm = LlrsW'(symbols) << 2;
      default: times_half_qm = LlrsW'(symbols);
    endcase
    return times_half_qm << 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------

  logic [31:0] word[DESC_WORDS];

  always_comb begin
    for (int n = 0; n < DESC_WORDS; n++) begin
      word[n] = desc_words[32*n+:32];
    end
  end

  // UCI section, all zero for a job without UCI
  logic                                 uci_en;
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
  logic [      NRE_W-1:0]               n_re_sch;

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

  job_param_t desc;

  always_ff @(posedge clk) begin
    if (desc_valid && desc_ready) begin
      desc            <= '0;
      desc.desc_index <= desc_index;
      desc.no_record  <= desc_skip;
      if (!desc_skip) begin
        desc.tbs            <= word[0][23:0];
        desc.n_re           <= word[1][15:0];
        desc.bg2            <= word[1][16];
        desc.layers_minus_1 <= {word[1][23], word[1][17]};
        desc.rv             <= word[1][19:18];
        desc.ndi            <= word[1][20];
        desc.et_en          <= word[1][21];
        desc.new_ctx        <= word[1][22];
        desc.qm             <= {word[1][26:24], 1'b0};
        desc.iter_max       <= word[1][31:27];
        desc.zc             <= word[2][8:0];
        desc.ctx            <= word[2][21:16];
        desc.tbs_lbrm       <= word[3][23:0];
        desc.rnti           <= word[4][15:0];
        desc.n_id           <= word[4][25:16];
        desc.softbuf_addr   <= {word[6][7:0], word[5]};
        desc.out_addr       <= {word[8][7:0], word[7]};
        desc.record_addr    <= {word[10][7:0], word[9][31:8], 8'd0};
        desc.user_tag       <= word[11];
        desc.scr_offset     <= word[12][SCR_OFFSET_W-1:0];
        desc.llr_clip       <= desc_llr_clip;
        desc.ms_offset      <= desc_ms_offset;
      end
    end
  end

  // ACK_MODE 0 clears the HARQ-ACK fields and ACK_MODE 2 the reserved count.
  // Symbol entries from N_SYMB on are kept as zero.
  always_ff @(posedge clk) begin
    if (desc_valid && desc_ready) begin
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
  // Sequence
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    SETUP_IDLE,
    SETUP_DECODE,
    SETUP_UCI_COUNTS,
    SETUP_UCI_SCAN,
    SETUP_UCI_NEED,
    SETUP_UCI_CHECK,
    SETUP_SIZES,
    SETUP_DIV_C,
    SETUP_SEGMENTS,
    SETUP_DIV_K,
    SETUP_FILLERS,
    SETUP_DIV_NRE,
    SETUP_E,
    SETUP_DIV_LBRM,
    SETUP_NCB,
    SETUP_NCB_CHECK,
    SETUP_DIV_K0,
    SETUP_Q0,
    SETUP_DIV_ROW0,
    SETUP_DIV_ROW1,
    SETUP_HW_LAST,
    SETUP_HW_POS,
    SETUP_DIV_HW,
    SETUP_CLASSIFY,
    SETUP_ROWS,
    SETUP_FINISH
  } setup_state_t;

  setup_state_t                     state;
  setup_state_t                     state_next;
  setup_state_t                     decode_next;
  logic                             divide_state;
  logic                             div_issued;
  logic                             div_loaded;
  logic         [             25:0] lbrm_x3;
  logic         [             20:0] k0_product;
  logic                             div_start;
  logic                             div_busy;
  logic                             div_done;
  logic         [DividendWidth-1:0] div_dividend;
  logic         [ DivisorWidth-1:0] div_divisor;
  logic         [DividendWidth-1:0] div_quotient;
  logic         [ DivisorWidth-1:0] div_remainder;
  logic                             crc_start;
  logic                             crc_busy;
  crc_matrix_t                      crc_matrix;
  logic                             setup_error;
  logic                             uci_error;
  logic                             error;

  // Derived values
  logic         [             24:0] b_size;
  logic                             segmented;
  logic         [             14:0] k_size;
  logic         [             14:0] n_size;
  logic         [             14:0] kcb_minus_crc;
  logic         [              9:0] two_zc;
  logic         [              3:0] lifting;
  logic         [        GROUP_W:0] groups;
  logic         [             19:0] cb_stride;
  logic         [              1:0] crc_poly;
  logic         [             13:0] c_full;
  logic         [             25:0] b_prime;
  logic         [             25:0] k_prime_full;
  logic         [          K_W-1:0] k_prime;
  logic         [          K_W-1:0] f;
  logic         [        NCB_W-1:0] fill_start;
  logic         [        NRE_W-1:0] re_quotient;
  logic         [        NRE_W-1:0] re_ceil;
  logic         [          E_W-1:0] e0;
  logic         [        LlrsW-1:0] e1;
  logic         [     CB_CNT_W-1:0] first_e1;
  logic         [  RowSymbolsW-1:0] row_symbols0;
  logic         [  RowSymbolsW-1:0] row_symbols1;
  logic         [        NCB_W-1:0] ncb;
  logic         [        NCB_W-1:0] ncb_free;
  logic         [        NCB_W-1:0] k0;
  logic         [        NCB_W-1:0] q0;
  logic         [        NCB_W-1:0] row_off0;
  logic         [        NCB_W-1:0] row_off1;
  logic         [            E_W:0] last_position;
  logic         [        NCB_W-1:0] hw_position;
  logic         [        COL_W-1:0] hw_col;
  logic                             harq_retx;
  logic                             harq_lost;
  logic         [        COL_W-1:0] hw_old;
  logic         [        COL_W-1:0] hw_new;
  logic         [        ROW_W-1:0] rows;

  // UCI derivation, with sums of up to three counts
  localparam int NeedW = UCI_Q_W + 2;

  logic     [    UCI_Q_W-1:0] q_a_total;
  logic     [    UCI_Q_W-1:0] q_d_total;
  logic     [     SYMB_W-1:0] first_stop;
  logic     [    UCI_Q_W-1:0] share_a;
  logic     [    UCI_Q_W-1:0] share_b;
  logic     [    UCI_Q_W-1:0] share_c;
  logic     [    UCI_Q_W-1:0] share_d;
  logic     [      NRE_W-1:0] uci_res;
  uci_hop_t [   UCI_HOPS-1:0] hop;
  logic     [     SYMB_W-1:0] scan_symbol;
  logic                       scan_valid;
  logic                       scan_hop;
  logic     [     SYMB_W-1:0] scan_index;
  logic     [   SYM_RE_W-1:0] scan_res;
  logic                       scan_dmrs;
  logic     [   SYM_RE_W-1:0] scan_pick_res;
  logic                       scan_pick_dmrs;
  logic     [   SYM_RE_W-1:0] scan_uci_res;
  logic     [      NRE_W-1:0] symbol_sum;
  logic     [   UCI_HOPS-1:0] seen_dmrs;
  logic     [   UCI_HOPS-1:0] ack_found;
  logic     [   UCI_HOPS-1:0] csi_found;
  logic     [      NRE_W-1:0] cap_ack        [UCI_HOPS];
  logic     [      NRE_W-1:0] cap_csi        [UCI_HOPS];
  logic     [      NeedW-1:0] need_b         [UCI_HOPS];
  logic     [      NeedW-1:0] need_c         [UCI_HOPS];
  logic     [RowSymbolsW-1:0] ack_symbols;
  logic     [RowSymbolsW-1:0] csi1_symbols;
  logic     [RowSymbolsW-1:0] csi2_symbols;
  logic     [UCI_BYTES_W-1:0] ack_bytes;
  logic     [UCI_BYTES_W-1:0] csi1_bytes;
  logic     [UCI_BYTES_W-1:0] csi2_bytes;

  assign desc_ready = (state == SETUP_IDLE);
  assign error = setup_error || uci_error;
  assign divide_state = (state == SETUP_DIV_C) || (state == SETUP_DIV_K)
      || (state == SETUP_DIV_NRE) || (state == SETUP_DIV_LBRM) || (state == SETUP_DIV_K0)
      || (state == SETUP_DIV_ROW0) || (state == SETUP_DIV_ROW1) || (state == SETUP_DIV_HW);
  assign div_start = divide_state && div_loaded && !div_issued;

  // Divider operands are registered in the first cycle of a divide state
  // and the divider starts in the second, to keep the state decode off the
  // divider's input paths.
  always_ff @(posedge clk) begin
    if (divide_state && !div_loaded) begin
      unique case (state)
        SETUP_DIV_C: begin
          div_dividend <= DividendWidth'(b_size);
          div_divisor  <= kcb_minus_crc;
        end
        SETUP_DIV_K: begin
          div_dividend <= b_prime;
          div_divisor  <= DivisorWidth'(c_full);
        end
        SETUP_DIV_NRE: begin
          div_dividend <= DividendWidth'(n_re_sch);
          div_divisor  <= DivisorWidth'(c_full);
        end
        SETUP_DIV_LBRM: begin
          div_dividend <= lbrm_x3;
          div_divisor  <= DivisorWidth'({c_full, 1'b0});
        end
        SETUP_DIV_K0: begin
          div_dividend <= DividendWidth'(k0_product);
          div_divisor  <= n_size;
        end
        SETUP_DIV_ROW0: begin
          div_dividend <= DividendWidth'(row_symbols0);
          div_divisor  <= ncb_free;
        end
        SETUP_DIV_ROW1: begin
          div_dividend <= DividendWidth'(row_symbols1);
          div_divisor  <= ncb_free;
        end
        default: begin
          div_dividend <= DividendWidth'(hw_position);
          div_divisor  <= DivisorWidth'(desc.zc);
        end
      endcase
    end
  end

  alm_seq_div #(
      .DIVIDEND_W(DividendWidth),
      .DIVISOR_W (DivisorWidth)
  ) u_seq_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .dividend (div_dividend),
      .divisor  (div_divisor),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  alm_crc_power u_crc_power (
      .clk   (clk),
      .rst_n (rst_n),
      .start (crc_start),
      .zc    (desc.zc),
      .poly  (crc_poly),
      .busy  (crc_busy),
      .matrix(crc_matrix)
  );

  // CRC24B for segmented blocks, otherwise the TB CRC
  assign crc_start = (state == SETUP_SIZES);
  assign crc_poly = segmented ? 2'd0 : ((desc.tbs > TbsCrc24Above) ? 2'd1 : 2'd2);

  // State order; a divide state moves on when its result is in
  assign decode_next = uci_en ? SETUP_UCI_COUNTS : SETUP_SIZES;

  always_comb begin
    state_next = state;
    unique case (state)
      SETUP_IDLE:       if (desc_valid) state_next = SETUP_DECODE;
      SETUP_DECODE:     state_next = desc.no_record ? SETUP_FINISH : decode_next;
      SETUP_UCI_COUNTS: state_next = SETUP_UCI_SCAN;
      SETUP_UCI_SCAN:   if (scan_symbol == n_symb) state_next = SETUP_UCI_NEED;
      SETUP_UCI_NEED:   state_next = SETUP_UCI_CHECK;
      SETUP_UCI_CHECK:  state_next = SETUP_SIZES;
      SETUP_SIZES:      state_next = segmented ? SETUP_DIV_C : SETUP_SEGMENTS;
      SETUP_DIV_C:      if (div_done) state_next = SETUP_SEGMENTS;
      SETUP_SEGMENTS:   state_next = SETUP_DIV_K;
      SETUP_DIV_K:      if (div_done) state_next = SETUP_FILLERS;
      SETUP_FILLERS:    state_next = SETUP_DIV_NRE;
      SETUP_DIV_NRE:    if (div_done) state_next = SETUP_E;
      SETUP_E:          state_next = (desc.tbs_lbrm != '0) ? SETUP_DIV_LBRM : SETUP_NCB;
      SETUP_DIV_LBRM:   if (div_done) state_next = SETUP_NCB;
      SETUP_NCB:        state_next = SETUP_NCB_CHECK;
      SETUP_NCB_CHECK:  state_next = (desc.rv != '0) ? SETUP_DIV_K0 : SETUP_Q0;
      SETUP_DIV_K0:     if (div_done) state_next = SETUP_Q0;
      SETUP_Q0:         state_next = SETUP_DIV_ROW0;
      SETUP_DIV_ROW0:   if (div_done) state_next = SETUP_DIV_ROW1;
      SETUP_DIV_ROW1:   if (div_done) state_next = SETUP_HW_LAST;
      SETUP_HW_LAST:    state_next = SETUP_HW_POS;
      SETUP_HW_POS:     state_next = SETUP_DIV_HW;
      SETUP_DIV_HW:     if (div_done) state_next = SETUP_CLASSIFY;
      SETUP_CLASSIFY:   if (classify_done) state_next = SETUP_ROWS;
      SETUP_ROWS:       state_next = SETUP_FINISH;
      SETUP_FINISH:     if (!crc_busy) state_next = SETUP_IDLE;
      default:          state_next = SETUP_IDLE;
    endcase

    // A rejected job stops at the first failed check
    if (error && (state != SETUP_IDLE) && (state != SETUP_DECODE) && (state != SETUP_FINISH)
        && !divide_state) begin
      state_next = SETUP_FINISH;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= SETUP_IDLE;
      div_issued     <= 1'b0;
      div_loaded     <= 1'b0;
      classify_valid <= 1'b0;
    end else begin
      state <= state_next;
      if (divide_state && !div_loaded) begin
        div_loaded <= 1'b1;
      end else if (div_done) begin
        div_loaded <= 1'b0;
      end
      if (div_start) begin
        div_issued <= 1'b1;
      end else if (div_done) begin
        div_issued <= 1'b0;
      end
      classify_valid <= (state == SETUP_DIV_HW) && div_done && !error;
    end
  end

  assign slot_write = (state == SETUP_FINISH) && !crc_busy;

  // ---------------------------------------------------------------------------
  // Derivation steps
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    unique case (state)
      SETUP_IDLE: begin
        setup_error <= 1'b0;
      end

      // Sizes from the descriptor alone
      SETUP_DECODE: begin
        b_size <= 25'(desc.tbs) + ((desc.tbs > TbsCrc24Above) ? 25'd24 : 25'd16);
        segmented     <= (25'(desc.tbs) + ((desc.tbs > TbsCrc24Above) ? 25'd24 : 25'd16))
            > (desc.bg2 ? 25'd3840 : 25'd8448);
        kcb_minus_crc <= desc.bg2 ? 15'd3816 : 15'd8424;
        k_size <= 15'(desc.zc) * (desc.bg2 ? 15'(SYS_COLS_BG2) : 15'(SYS_COLS_BG1));
        n_size <= 15'(desc.zc) * (desc.bg2 ? 15'(COLS_BG2 - 2) : 15'(COLS_BG1 - 2));
        two_zc <= {desc.zc, 1'b0};
        lbrm_x3 <= 26'({desc.tbs_lbrm, 1'b0}) + 26'(desc.tbs_lbrm);
        lifting <= lifting_set(desc.zc);
        groups <= (GROUP_W + 1)'((10'(desc.zc) + 10'd31) >> 5);
        if ((desc.qm == 4'd0) || (desc.qm > 4'd8) || (desc.iter_max == '0) || (desc.tbs == '0)
            || (desc.tbs[2:0] != '0) || (desc.n_re == '0) || (desc.softbuf_addr[8:0] != '0)
            || (desc.out_addr[4:0] != '0)) begin
          setup_error <= 1'b1;
        end
      end

      SETUP_SIZES: begin
        cb_stride <= 20'({7'(((desc.bg2 ? 11'd50 : 11'd66) * 11'(groups) + 11'd15) >> 4), 9'd0});
        c_full    <= 14'd1;
        if (!lifting[3] || (desc.zc > ZC_W'(P))) begin
          setup_error <= 1'b1;
        end
      end

      SETUP_DIV_C: begin
        if (div_done) begin
          c_full <= 14'(div_quotient) + ((div_remainder != '0) ? 14'd1 : 14'd0);
        end
      end

      // B' = B + C * L
      SETUP_SEGMENTS: begin
        b_prime <= 26'(b_size) + (segmented ? 26'({c_full, 4'b0000} + {c_full, 3'b000}) : 26'd0);
        if (c_full > 14'(CB_MAX)) begin
          setup_error <= 1'b1;
        end
      end

      SETUP_DIV_K: begin
        if (div_done) begin
          k_prime_full <= div_quotient;
          if (div_remainder != '0) begin
            setup_error <= 1'b1;
          end
        end
      end

      SETUP_FILLERS: begin
        k_prime    <= K_W'(k_prime_full);
        f          <= K_W'(26'(k_size) - k_prime_full);
        fill_start <= NCB_W'(k_prime_full - 26'(two_zc));
        if ((k_prime_full > 26'(k_size)) || (k_prime_full < 26'(two_zc))) begin
          setup_error <= 1'b1;
        end
      end

      SETUP_DIV_NRE: begin
        if (div_done) begin
          re_quotient <= NRE_W'(div_quotient);
          re_ceil     <= NRE_W'(div_quotient) + NRE_W'(div_remainder != '0);
          first_e1    <= CB_CNT_W'(c_full - 14'(div_remainder));
          if (div_quotient == '0) begin
            setup_error <= 1'b1;
          end
        end
      end

      // E / Qm here and E in SETUP_NCB, one add on each path
      SETUP_E: begin
        row_symbols0 <= times_layers(re_quotient, desc.layers_minus_1);
        row_symbols1 <= times_layers(re_ceil, desc.layers_minus_1);
        ncb          <= n_size;
      end

      SETUP_DIV_LBRM: begin
        if (div_done && (div_quotient < 26'(n_size))) begin
          ncb <= NCB_W'(div_quotient);
        end
      end

      SETUP_NCB: begin
        e0       <= E_W'(times_qm(row_symbols0, desc.qm));
        e1       <= times_qm(row_symbols1, desc.qm);
        ncb_free <= ncb - NCB_W'(f);
        k0       <= '0;
        if (ncb < NCB_W'(k_size - 15'(two_zc))) begin
          setup_error <= 1'b1;
        end
      end

      SETUP_NCB_CHECK: begin
        k0_product <= 21'(ncb) * 21'(k0_numerator(desc.bg2, desc.rv));
        if (e1 > (LlrsW'(ncb_free) << 4) - LlrsW'(ncb_free)) begin
          setup_error <= 1'b1;
        end
      end

      SETUP_DIV_K0: begin
        if (div_done) begin
          k0 <= NCB_W'(div_quotient[5:0]) * NCB_W'(desc.zc);
        end
      end

      // First filler-free position of the RV
      SETUP_Q0: begin
        if (k0 < fill_start) begin
          q0 <= k0;
        end else if (k0 < fill_start + NCB_W'(f)) begin
          // A start at fill_start equal to ncb_free wraps to 0
          q0 <= (fill_start == ncb_free) ? '0 : fill_start;
        end else begin
          q0 <= k0 - NCB_W'(f);
        end
      end

      SETUP_DIV_ROW0: begin
        if (div_done) begin
          row_off0 <= NCB_W'(div_remainder);
        end
      end

      SETUP_DIV_ROW1: begin
        if (div_done) begin
          row_off1 <= NCB_W'(div_remainder);
        end
      end

      // Highest position that E1 LLRs reach
      SETUP_HW_LAST: begin
        last_position <= (E_W + 1)'(q0) + (E_W + 1)'(e1) - 1'b1;
      end

      SETUP_HW_POS: begin
        if (last_position >= (E_W + 1)'(ncb_free)) begin
          hw_position <= ncb - 1'b1;
        end else if (last_position < (E_W + 1)'(fill_start)) begin
          hw_position <= NCB_W'(last_position);
        end else begin
          hw_position <= NCB_W'(last_position) + NCB_W'(f);
        end
      end

      SETUP_DIV_HW: begin
        if (div_done) begin
          hw_col <= COL_W'(div_quotient) + COL_W'(FIRST_COL);
        end
      end

      SETUP_CLASSIFY: begin
        if (classify_done) begin
          harq_retx <= classify_retx;
          harq_lost <= classify_lost;
          hw_old    <= classify_hw_old;
          hw_new    <= classify_hw_new;
        end
      end

      SETUP_ROWS: begin
        if (desc.bg2) begin
          rows <= (hw_new > COL_W'(13)) ? ROW_W'(hw_new - COL_W'(9)) : ROW_W'(4);
        end else begin
          rows <= (hw_new > COL_W'(25)) ? ROW_W'(hw_new - COL_W'(21)) : ROW_W'(4);
        end
      end

      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // UCI hops, start symbols and capacities
  // ---------------------------------------------------------------------------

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

  always_ff @(posedge clk) begin
    unique case (state)
      SETUP_IDLE: begin
        uci_error <= 1'b0;
      end

      // Field checks of the UCI section
      SETUP_DECODE: begin
        n_re_sch <= desc.n_re;
        if (uci_en && ((n_symb == '0) || (n_symb > SYMB_W'(UCI_SYMBOLS)) || (ack_mode == 2'd3)
            || (ack_kind == 2'd3) || (csi1_kind == 2'd3) || (csi2_kind == 2'd3)
            || (uci_addr[4:0] != '0))) begin
          uci_error <= 1'b1;
        end
      end

      // Hop bounds and per-hop counts. A start symbol stays at the hop's end
      // until the scan finds one.
      SETUP_UCI_COUNTS: begin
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
          uci_error <= 1'b1;
        end
      end

      // One symbol per cycle, picked and then added to its hop
      SETUP_UCI_SCAN: begin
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
        end
      end

      // REs each step needs in a hop, and the UL-SCH count
      SETUP_UCI_NEED: begin
        for (int h = 0; h < UCI_HOPS; h++) begin
          need_b[h] <= NeedW'(hop[h].q_a) + NeedW'(hop[h].q_b);
          need_c[h] <= NeedW'(hop[h].q_b) + NeedW'(hop[h].q_c)
              + ((ack_mode == 2'd2) ? NeedW'(hop[h].q_a) : '0);
          if (hop[h].q_a > cap_ack[h]) begin
            uci_error <= 1'b1;
          end
        end
        ack_symbols  <= times_layers(q_ack, desc.layers_minus_1);
        csi1_symbols <= times_layers(q_csi1, desc.layers_minus_1);
        csi2_symbols <= times_layers(q_csi2, desc.layers_minus_1);
        if (symbol_sum != desc.n_re) begin
          uci_error <= 1'b1;
        end
      end

      SETUP_UCI_CHECK: begin
        for (int h = 0; h < UCI_HOPS; h++) begin
          if ((need_b[h] > NeedW'(cap_csi[h])) || (need_c[h] > NeedW'(cap_csi[h]))) begin
            uci_error <= 1'b1;
          end
        end
        // A job that passes the checks places every UCI RE inside its hop
        // sums, so N_RE_SCH lies in [0, N_RE] and the sums may wrap.
        n_re_sch   <= desc.n_re - uci_res;
        ack_bytes  <= UCI_BYTES_W'(times_qm(ack_symbols, desc.qm));
        csi1_bytes <= UCI_BYTES_W'(times_qm(csi1_symbols, desc.qm));
        csi2_bytes <= UCI_BYTES_W'(times_qm(csi2_symbols, desc.qm));
      end

      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Classification request
  // ---------------------------------------------------------------------------

  assign classify_ctx     = desc.ctx;
  assign classify_new_ctx = desc.new_ctx;
  assign classify_rnti    = desc.rnti;
  assign classify_ndi     = desc.ndi;
  assign classify_bg2     = desc.bg2;
  assign classify_zc      = desc.zc;
  assign classify_c       = CB_CNT_W'(c_full);
  assign classify_ncb     = ncb;
  assign classify_hw      = hw_col;

  // ---------------------------------------------------------------------------
  // Slot contents
  // ---------------------------------------------------------------------------

  // A rejected or written-off job carries its descriptor fields only, with
  // every derived field zero.
  always_comb begin
    slot_param = desc;
    if (desc.no_record) begin
      slot_param = '0;
      slot_param.desc_index = desc.desc_index;
      slot_param.no_record = 1'b1;
    end else if (error) begin
      slot_param.param_err = 1'b1;
    end else begin
      slot_param.i_ls         = lifting[2:0];
      slot_param.c            = CB_CNT_W'(c_full);
      slot_param.k_prime      = k_prime;
      slot_param.f            = f;
      slot_param.tb_crc24     = (desc.tbs > TbsCrc24Above);
      slot_param.cb_crc       = segmented;
      slot_param.e0           = e0;
      slot_param.e1           = E_W'(e1);
      slot_param.first_e1     = first_e1;
      slot_param.ncb          = ncb;
      slot_param.k0           = k0;
      slot_param.q0           = q0;
      slot_param.fill_start   = fill_start;
      slot_param.ncb_free     = ncb_free;
      slot_param.row_off0     = row_off0;
      slot_param.row_off1     = row_off1;
      slot_param.hw_col       = hw_col;
      slot_param.hw_old_valid = harq_retx;
      slot_param.hw_old       = hw_old;
      slot_param.hw_new       = hw_new;
      slot_param.rows         = rows;
      slot_param.harq_retx    = harq_retx;
      slot_param.harq_lost    = harq_lost;
      slot_param.groups       = groups;
      slot_param.cb_stride    = cb_stride;
      slot_param.crc_azc      = crc_matrix;
    end
  end

  // The UCI store entry follows the same rule: a rejected or written-off job
  // keeps the descriptor fields, and N_RE_SCH and the derived UCI values are
  // zero.
  always_comb begin
    uci_param                = '0;
    uci_param.reject         = desc.no_record || error;
    uci_param.n_re           = desc.n_re;
    uci_param.layers_minus_1 = desc.layers_minus_1;
    uci_param.qm             = desc.qm;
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
    if (!desc.no_record && !error) begin
      uci_param.n_re_sch = n_re_sch;
      if (uci_en) begin
        uci_param.hop        = hop;
        uci_param.ack_bytes  = ack_bytes;
        uci_param.csi1_bytes = csi1_bytes;
        uci_param.csi2_bytes = csi2_bytes;
      end
    end
  end

  logic unused_busy;
  assign unused_busy = div_busy;

endmodule
