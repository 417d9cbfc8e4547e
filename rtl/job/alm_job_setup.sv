// =============================================================================
// alm_job_setup.sv : per-job parameter derivation and checks
// =============================================================================

module alm_job_setup
  import alm_pkg::*;
  import alm_job_pkg::*;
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
    output sb_fmt_t                        classify_sb_fmt,
    output logic       [   SB_SHIFT_W-1:0] classify_sb_shift,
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

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------

  logic [31:0] word[DESC_WORDS];

  always_comb begin
    for (int n = 0; n < DESC_WORDS; n++) begin
      word[n] = desc_words[32*n+:32];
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
        desc.qm             <= (word[1][26:24] == 3'd0) ? 4'd1 : {word[1][26:24], 1'b0};
        desc.iter_max       <= word[1][31:27];
        desc.zc             <= word[2][8:0];
        desc.ctx            <= word[2][21:16];
        desc.sb_fmt         <= word[2][25:24];
        desc.sb_shift       <= word[2][27:26];
        desc.tbs_lbrm       <= word[3][23:0];
        desc.rnti           <= word[4][15:0];
        desc.n_id           <= word[4][25:16];
        desc.softbuf_addr   <= {word[6][7:0], word[5]};
        desc.out_addr       <= {word[8][7:0], word[7]};
        desc.record_addr    <= {word[10][7:0], word[9][31:8], 8'd0};
        desc.user_tag       <= word[11];
        desc.scr_offset     <= word[12][SCR_OFFSET_W-1:0];
        desc.tp_en          <= word[13][16];
        desc.tp_mrb         <= word[13][TP_MRB_W-1:0];
        desc.llr_clip       <= desc_llr_clip;
        desc.ms_offset      <= desc_ms_offset;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    SETUP_IDLE,
    SETUP_DECODE,
    SETUP_DIV_TP,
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
  logic                             reject;

  // UCI section
  logic                             capture;
  logic                             uci_en;
  logic                             uci_scan_done;
  logic         [        NRE_W-1:0] n_re_sch;

  // Transform precoding
  logic         [      TP_SIZE_W:0] tp_lookup;
  logic         [    TP_SIZE_W-1:0] tp_size;
  logic         [        MSC_W-1:0] tp_msc;

  // Derived values
  logic         [             24:0] b_size;
  logic                             segmented;
  logic         [             14:0] k_size;
  logic         [             14:0] n_size;
  logic         [             14:0] kcb_minus_crc;
  logic         [              9:0] two_zc;
  logic         [              3:0] lifting;
  logic         [        GROUP_W:0] groups;
  logic         [              9:0] cb_lines;
  logic         [             11:0] cb_units;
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
  logic         [       LLRS_W-1:0] e1;
  logic         [     CB_CNT_W-1:0] first_e1;
  logic         [ROW_SYMBOLS_W-1:0] row_symbols0;
  logic         [ROW_SYMBOLS_W-1:0] row_symbols1;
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

  assign desc_ready = (state == SETUP_IDLE);
  assign capture = desc_valid && desc_ready;
  assign error = setup_error || uci_error;
  assign reject = desc.no_record || error;
  assign divide_state = (state == SETUP_DIV_TP) || (state == SETUP_DIV_C) || (state == SETUP_DIV_K)
      || (state == SETUP_DIV_NRE) || (state == SETUP_DIV_LBRM) || (state == SETUP_DIV_K0)
      || (state == SETUP_DIV_ROW0) || (state == SETUP_DIV_ROW1) || (state == SETUP_DIV_HW);
  assign div_start = divide_state && div_loaded && !div_issued;

  // Divider operands are registered in the first cycle of a divide state
  // and the divider starts in the second, to keep the state decode off the
  // divider's input paths.
  always_ff @(posedge clk) begin
    if (divide_state && !div_loaded) begin
      unique case (state)
        SETUP_DIV_TP: begin
          div_dividend <= DividendWidth'(desc.n_re);
          div_divisor  <= DivisorWidth'(tp_msc);
        end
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
      SETUP_DECODE: begin
        if (desc.no_record) begin
          state_next = SETUP_FINISH;
        end else begin
          state_next = desc.tp_en ? SETUP_DIV_TP : decode_next;
        end
      end
      SETUP_DIV_TP:     if (div_done) state_next = decode_next;
      SETUP_UCI_COUNTS: state_next = SETUP_UCI_SCAN;
      SETUP_UCI_SCAN:   if (uci_scan_done) state_next = SETUP_UCI_NEED;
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
        tp_size <= desc.tp_en ? tp_lookup[TP_SIZE_W-1:0] : '0;
        tp_msc <= (MSC_W'(desc.tp_mrb) << 3) + (MSC_W'(desc.tp_mrb) << 2);
        if (desc.tp_en && ((desc.layers_minus_1 != '0) || !tp_lookup[TP_SIZE_W])) begin
          setup_error <= 1'b1;
        end
        if (((desc.qm == 4'd1) && !desc.tp_en) || (desc.qm > 4'd8) || (desc.iter_max == '0)
            || (desc.tbs == '0)
            || (desc.tbs[2:0] != '0) || (desc.n_re == '0) || (desc.softbuf_addr[8:0] != '0)
            || (desc.out_addr[4:0] != '0) || (desc.sb_fmt == SB_FMT_BAD)) begin
          setup_error <= 1'b1;
        end
      end

      // N_RE must be whole symbols
      SETUP_DIV_TP: begin
        if (div_done && (div_remainder != '0)) begin
          setup_error <= 1'b1;
        end
      end

      // CB stride in three steps: lines, 8-byte units (b / 2 a line), 512-byte blocks
      SETUP_SIZES: begin
        cb_lines <= (desc.bg2 ? 10'd50 : 10'd66) * 10'(groups);
        c_full   <= 14'd1;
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
        unique case (desc.sb_fmt)
          SB_FMT_6: cb_units <= 12'(cb_lines) + {1'b0, cb_lines, 1'b0};
          SB_FMT_4: cb_units <= {1'b0, cb_lines, 1'b0};
          default:  cb_units <= {cb_lines, 2'b00};
        endcase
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
        cb_stride  <= 20'({(cb_units + 12'd63) >> 6, 9'd0});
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
        if (e1 > (LLRS_W'(ncb_free) << 4) - LLRS_W'(ncb_free)) begin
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
  // UCI section
  // ---------------------------------------------------------------------------

  // The section is derived ahead of the CB sizes, because N_RE_SCH takes the
  // place of N_RE in the division by C.
  alm_uci_setup u_uci_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .capture       (capture),
      .desc_words    (desc_words),
      .desc_skip     (desc_skip),
      .n_re          (desc.n_re),
      .layers_minus_1(desc.layers_minus_1),
      .qm            (desc.qm),
      .tp_en         (desc.tp_en),
      .tp_msc        (tp_msc),
      .step_idle     (state == SETUP_IDLE),
      .step_decode   (state == SETUP_DECODE),
      .step_counts   (state == SETUP_UCI_COUNTS),
      .step_scan     (state == SETUP_UCI_SCAN),
      .step_need     (state == SETUP_UCI_NEED),
      .step_check    (state == SETUP_UCI_CHECK),
      .scan_done     (uci_scan_done),
      .uci_en        (uci_en),
      .error         (uci_error),
      .n_re_sch      (n_re_sch),
      .reject        (reject),
      .uci_param     (uci_param)
  );

  // ---------------------------------------------------------------------------
  // Classification request
  // ---------------------------------------------------------------------------

  assign classify_ctx      = desc.ctx;
  assign classify_new_ctx  = desc.new_ctx;
  assign classify_rnti     = desc.rnti;
  assign classify_ndi      = desc.ndi;
  assign classify_bg2      = desc.bg2;
  assign classify_zc       = desc.zc;
  assign classify_c        = CB_CNT_W'(c_full);
  assign classify_ncb      = ncb;
  assign classify_hw       = hw_col;
  assign classify_sb_fmt   = desc.sb_fmt;
  assign classify_sb_shift = desc.sb_shift;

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
      slot_param.tp_size      = tp_size;
    end
  end

  assign tp_lookup = alm_tp_table_pkg::tp_size_of(desc.tp_mrb);

  logic unused_busy;
  assign unused_busy = div_busy;

endmodule
