// =============================================================================
// alm_uci_map.sv : UCI RE classes, one tag per input beat
// =============================================================================

module alm_uci_map
  import alm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          alm_slot_if.reader    slots,
          alm_slot_rd_if.reader uci_rd,
          alm_stream_if.source  tag_out
);

  localparam int Steps = 4;
  localparam int StepA = 0;
  localparam int StepB = 1;
  localparam int StepC = 2;
  localparam int StepD = 3;
  localparam int SymbolSlots = 2 ** SYMB_W;
  localparam int PlanDepth = 2;
  localparam int TagDepth = 32;
  localparam int PlanCountW = $clog2(PlanDepth + 1);
  localparam int TagCountW = $clog2(TagDepth + 1);

  typedef logic [SYM_RE_W-1:0] re_count_t;
  typedef logic [UCI_Q_W-1:0] q_count_t;

  // REs a step takes in one symbol, and the available REs passed over
  // between two takes (floor(M / r) - 1)
  typedef struct packed {
    re_count_t take;
    re_count_t skip;
  } step_plan_t;

  // One symbol of a UCI job, or a whole job without UCI
  typedef struct packed {
    job_tag_t               job;
    logic [NRE_W-1:0]       last_re;
    logic                   job_first;
    logic                   job_last;
    logic                   two_beats;
    logic                   ack_full;
    logic [3:0]             qm;
    uci_kind_t              ack_kind;
    uci_kind_t              csi1_kind;
    uci_kind_t              csi2_kind;
    logic [NRE_W-1:0]       n_re_sch;
    step_plan_t [Steps-1:0] step;
  } plan_t;

  // One beat on its way through the step pipeline
  typedef struct packed {
    job_tag_t         job;
    logic             re_end;
    logic             rec_first;
    logic             job_first;
    logic             job_last;
    logic             ack_full;
    logic [3:0]       qm;
    uci_kind_t        ack_kind;
    uci_kind_t        csi1_kind;
    uci_kind_t        csi2_kind;
    logic [NRE_W-1:0] n_re_sch;
  } item_t;

  typedef enum logic [2:0] {
    P_WAIT,
    P_SYMBOL,
    P_STEP_A,
    P_STEP_B,
    P_STEP_C,
    P_STEP_D,
    P_DIVIDE
  } plan_state_t;

  function automatic re_count_t take_of(q_count_t left, re_count_t avail);
    return (left < q_count_t'(avail)) ? re_count_t'(left) : avail;
  endfunction

  // A step divides only when it ends inside the symbol
  function automatic logic divides(q_count_t left, re_count_t avail);
    return (left != '0) && (left < q_count_t'(avail));
  endfunction

  // ---------------------------------------------------------------------------
  // Job walk
  // ---------------------------------------------------------------------------

  uci_param_t                    entry;
  plan_state_t                   plan_state;
  job_tag_t                      walk_job;
  logic                          walk_live;
  logic                          accept;
  logic                          whole_job;
  logic        [SymbolSlots-1:0] filled;
  logic        [SymbolSlots-1:0] filled_now;
  re_count_t                     symbol_re;
  logic                          symbol_dmrs;
  logic        [     SYMB_W-1:0] symbol;
  logic                          first_symbol;
  logic                          first_record;
  logic                          symbol_hop;
  logic                          hop_now;
  logic                          more;
  logic                          sym_last;
  logic                          sym_ack;
  logic                          sym_csi;
  re_count_t                     sym_re;
  re_count_t                     rest_b;
  re_count_t                     base_c;
  re_count_t                     rest_c;
  q_count_t    [      Steps-1:0] left;
  re_count_t   [      Steps-1:0] take;
  logic        [      Steps-1:0] divided;
  re_count_t   [      Steps-1:0] div_dividend;
  re_count_t   [      Steps-1:0] div_divisor;
  logic        [      Steps-1:0] div_start;
  logic        [      Steps-1:0] div_busy;
  logic        [      Steps-1:0] div_done;
  re_count_t   [      Steps-1:0] div_quotient;
  re_count_t   [      Steps-1:0] div_remainder;
  logic                          plan_push;
  logic                          plan_ready;
  plan_t                         plan_in;
  logic        [ PlanCountW-1:0] plan_count;

  assign uci_rd.slot = tag_slot(walk_job);
  assign entry       = uci_rd.fields;
  assign walk_live   = tag_live(walk_job, slots.ready, slots.lap);

  // A job without UCI is one record of every RE, planned in the wait state
  assign whole_job   = !entry.reject && !entry.uci_en;
  assign accept      = (plan_state == P_WAIT) && walk_live && (!whole_job || plan_ready);

  // Symbol numbers past the table read as empty DMRS symbols
  always_comb begin
    filled_now  = '0;
    symbol_re   = '0;
    symbol_dmrs = 1'b1;
    for (int l = 0; l < UCI_SYMBOLS; l++) begin
      filled_now[l] = (entry.sym_re[l] != '0) && (SYMB_W'(l) < entry.n_symb);
      if (symbol == SYMB_W'(l)) begin
        symbol_re   = entry.sym_re[l];
        symbol_dmrs = entry.sym_dmrs[l];
      end
    end
  end

  // Symbols after the current one that still carry REs
  assign more       = |(filled >> symbol >> 1);

  // Hop 1 is empty without frequency hopping
  assign symbol_hop = (symbol >= entry.hop[1].first) && (symbol < entry.hop[1].stop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_state <= P_WAIT;
      walk_job   <= '0;
    end else begin
      unique case (plan_state)
        P_WAIT: begin
          if (accept) begin
            if (entry.reject || whole_job) begin
              walk_job <= tag_next(walk_job);
            end else begin
              plan_state <= P_SYMBOL;
            end
          end
        end
        P_SYMBOL: begin
          if (filled[symbol]) begin
            plan_state <= P_STEP_A;
          end else if (!more) begin
            walk_job   <= tag_next(walk_job);
            plan_state <= P_WAIT;
          end
        end
        P_STEP_A: plan_state <= P_STEP_B;
        P_STEP_B: plan_state <= P_STEP_C;
        P_STEP_C: plan_state <= P_STEP_D;
        P_STEP_D: plan_state <= P_DIVIDE;
        P_DIVIDE: begin
          if (plan_push) begin
            if (sym_last) begin
              walk_job   <= tag_next(walk_job);
              plan_state <= P_WAIT;
            end else begin
              plan_state <= P_SYMBOL;
            end
          end
        end
        default:  plan_state <= P_WAIT;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol plan
  // ---------------------------------------------------------------------------

  // Each step takes min(r, M) REs of its available set in a symbol, so the
  // available counts of B, C and D follow from the takes before them
  // without waiting for a division.
  always_ff @(posedge clk) begin
    unique case (plan_state)
      P_WAIT: begin
        symbol       <= '0;
        first_symbol <= 1'b1;
        first_record <= 1'b1;
        filled       <= filled_now;
      end
      P_SYMBOL: begin
        sym_re   <= symbol_re;
        sym_ack  <= !symbol_dmrs && (symbol >= entry.hop[symbol_hop].l_ack);
        sym_csi  <= !symbol_dmrs && (symbol >= entry.hop[symbol_hop].l_csi);
        sym_last <= !more;
        if (first_symbol || (symbol_hop != hop_now)) begin
          left[StepA] <= entry.hop[symbol_hop].q_a;
          left[StepB] <= entry.hop[symbol_hop].q_b;
          left[StepC] <= entry.hop[symbol_hop].q_c;
          left[StepD] <= entry.hop[symbol_hop].q_d;
        end
        hop_now      <= symbol_hop;
        first_symbol <= 1'b0;
        if (!filled[symbol]) begin
          symbol <= symbol + 1'b1;
        end
      end
      P_STEP_A: begin
        take[StepA] <= take_of(left[StepA], div_dividend[StepA]);
        left[StepA] <= left[StepA] - q_count_t'(take_of(left[StepA], div_dividend[StepA]));
        rest_b <= sym_csi ? sym_re - take_of(left[StepA], div_dividend[StepA]) : '0;
        base_c <= (entry.ack_mode == ACK_MODE_FULL) ? sym_re - take_of(
            left[StepA], div_dividend[StepA]
        ) : sym_re;
      end
      P_STEP_B: begin
        take[StepB] <= take_of(left[StepB], rest_b);
        left[StepB] <= left[StepB] - q_count_t'(take_of(left[StepB], rest_b));
        rest_c      <= sym_csi ? base_c - take_of(left[StepB], rest_b) : '0;
      end
      P_STEP_C: begin
        take[StepC] <= take_of(left[StepC], rest_c);
        left[StepC] <= left[StepC] - q_count_t'(take_of(left[StepC], rest_c));
      end
      P_STEP_D: begin
        take[StepD] <= take_of(left[StepD], div_dividend[StepD]);
        left[StepD] <= left[StepD] - q_count_t'(take_of(left[StepD], div_dividend[StepD]));
      end
      P_DIVIDE: begin
        if (plan_push) begin
          symbol       <= symbol + 1'b1;
          first_record <= 1'b0;
        end
      end
      default: ;
    endcase
  end

  // Available REs of each step in the symbol
  assign div_dividend[StepA] = sym_ack ? sym_re : '0;
  assign div_dividend[StepB] = rest_b;
  assign div_dividend[StepC] = rest_c;
  assign div_dividend[StepD] = (entry.ack_mode == ACK_MODE_RESERVED) ? take[StepA] : '0;

  always_comb begin
    for (int s = 0; s < Steps; s++) begin
      div_divisor[s] = re_count_t'(left[s]);
    end
    div_start[StepA] = (plan_state == P_STEP_A) && divides(left[StepA], div_dividend[StepA]);
    div_start[StepB] = (plan_state == P_STEP_B) && divides(left[StepB], div_dividend[StepB]);
    div_start[StepC] = (plan_state == P_STEP_C) && divides(left[StepC], div_dividend[StepC]);
    div_start[StepD] = (plan_state == P_STEP_D) && divides(left[StepD], div_dividend[StepD]);
  end

  always_ff @(posedge clk) begin
    if (plan_state == P_SYMBOL) begin
      divided <= '0;
    end else begin
      divided <= divided | div_start;
    end
  end

  for (genvar s = 0; s < Steps; s++) begin : g_divider
    alm_seq_div #(
        .DIVIDEND_W(SYM_RE_W),
        .DIVISOR_W (SYM_RE_W)
    ) u_div (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (div_start[s]),
        .dividend (div_dividend[s]),
        .divisor  (div_divisor[s]),
        .busy     (div_busy[s]),
        .done     (div_done[s]),
        .quotient (div_quotient[s]),
        .remainder(div_remainder[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Plan queue
  // ---------------------------------------------------------------------------

  assign plan_push = ((plan_state == P_DIVIDE) && !(|div_busy) && plan_ready)
                  || ((plan_state == P_WAIT) && walk_live && whole_job && plan_ready);

  always_comb begin
    plan_in.job       = walk_job;
    plan_in.job_first = (plan_state == P_WAIT) || first_record;
    plan_in.two_beats = entry.layers_minus_1[1];
    plan_in.ack_full  = (entry.ack_mode == ACK_MODE_FULL);
    plan_in.qm        = entry.qm;
    plan_in.ack_kind  = entry.ack_kind;
    plan_in.csi1_kind = entry.csi1_kind;
    plan_in.csi2_kind = entry.csi2_kind;
    plan_in.n_re_sch  = entry.n_re_sch;
    if (plan_state == P_WAIT) begin
      plan_in.last_re  = entry.n_re - 1'b1;
      plan_in.job_last = 1'b1;
      plan_in.step     = '0;
    end else begin
      plan_in.last_re  = NRE_W'(sym_re) - 1'b1;
      plan_in.job_last = sym_last;
      for (int s = 0; s < Steps; s++) begin
        plan_in.step[s].take = take[s];
        plan_in.step[s].skip = divided[s] ? div_quotient[s] - 1'b1 : '0;
      end
    end
  end

  plan_t plan_head;
  logic  plan_valid;
  logic  plan_pop;

  alm_fifo #(
      .WIDTH       ($bits(plan_t)),
      .DEPTH       (PlanDepth),
      .FALL_THROUGH(1'b0)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plan_push),
      .in_ready (plan_ready),
      .in_data  (plan_in),
      .out_valid(plan_valid),
      .out_ready(plan_pop),
      .out_data (plan_head),
      .count    (plan_count)
  );

  // ---------------------------------------------------------------------------
  // Beat source
  // ---------------------------------------------------------------------------

  // The whole pipeline moves when the tag FIFO has room, so a beat in
  // flight always has a place to land
  logic              advance;
  logic  [NRE_W-1:0] re_index;
  logic              second_beat;
  logic              head_re_end;
  logic              head_rec_last;
  logic  [      4:0] stage_valid;
  item_t [      4:0] stage_item;
  item_t             head_item;

  assign head_re_end   = !plan_head.two_beats || second_beat;
  assign head_rec_last = (re_index == plan_head.last_re);
  assign plan_pop      = advance && plan_valid && head_re_end && head_rec_last;

  always_comb begin
    head_item.job       = plan_head.job;
    head_item.re_end    = head_re_end;
    head_item.rec_first = (re_index == '0);
    head_item.job_first = plan_head.job_first && (re_index == '0);
    head_item.job_last  = plan_head.job_last && head_rec_last;
    head_item.ack_full  = plan_head.ack_full;
    head_item.qm        = plan_head.qm;
    head_item.ack_kind  = plan_head.ack_kind;
    head_item.csi1_kind = plan_head.csi1_kind;
    head_item.csi2_kind = plan_head.csi2_kind;
    head_item.n_re_sch  = plan_head.n_re_sch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_index    <= '0;
      second_beat <= 1'b0;
    end else if (advance && plan_valid) begin
      second_beat <= !head_re_end;
      if (head_re_end) begin
        re_index <= head_rec_last ? '0 : re_index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step pipeline
  // ---------------------------------------------------------------------------

  // Stage 0 holds the beat, stage s + 1 the beat after step s. Each step
  // keeps the takes left in the symbol and the available REs to pass over
  // before the next take; both beats of an RE see the same state.
  step_plan_t [Steps-1:0] stage0_step;
  step_plan_t [Steps-1:1] stage1_step;
  step_plan_t [Steps-1:2] stage2_step;
  step_plan_t             stage3_step;
  logic       [Steps-1:0] hit;
  logic       [Steps-1:0] avail;
  logic       [  StepA:0] stage1_hit;
  logic       [  StepB:0] stage2_hit;
  logic       [  StepC:0] stage3_hit;
  logic       [  StepD:0] stage4_hit;
  step_plan_t [Steps-1:0] step_now;
  re_count_t  [Steps-1:0] gap;
  re_count_t  [Steps-1:0] gap_now;
  re_count_t  [Steps-1:0] takes_left;
  re_count_t  [Steps-1:0] takes_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[3:0], plan_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_item  <= {stage_item[3:0], head_item};
      stage0_step <= plan_head.step;
      stage1_step <= stage0_step[Steps-1:1];
      stage2_step <= stage1_step[Steps-1:2];
      stage3_step <= stage2_step[Steps-1];
      stage1_hit  <= hit[StepA];
      stage2_hit  <= {hit[StepB], stage1_hit};
      stage3_hit  <= {hit[StepC], stage2_hit};
      stage4_hit  <= {hit[StepD], stage3_hit};
    end
  end

  // The symbol's plan of each step, at the stage that runs the step
  assign step_now[StepA] = stage0_step[StepA];
  assign step_now[StepB] = stage1_step[StepB];
  assign step_now[StepC] = stage2_step[StepC];
  assign step_now[StepD] = stage3_step;

  // B never takes an RE of A. C takes reserved REs but not HARQ-ACK ones,
  // and D takes only reserved REs.
  assign avail[StepA] = 1'b1;
  assign avail[StepB] = !stage1_hit[StepA];
  assign avail[StepC] = !stage2_hit[StepB] && !(stage_item[StepC].ack_full && stage2_hit[StepA]);
  assign avail[StepD] = stage3_hit[StepA] && !stage_item[StepD].ack_full;

  for (genvar s = 0; s < Steps; s++) begin : g_step
    logic step_move;

    assign gap_now[s]   = stage_item[s].rec_first ? '0 : gap[s];
    assign takes_now[s] = stage_item[s].rec_first ? step_now[s].take : takes_left[s];
    assign hit[s]       = avail[s] && (takes_now[s] != '0) && (gap_now[s] == '0);
    assign step_move    = advance && stage_valid[s] && stage_item[s].re_end;

    always_ff @(posedge clk) begin
      if (step_move) begin
        takes_left[s] <= takes_now[s] - re_count_t'(hit[s]);
        if (hit[s]) begin
          gap[s] <= step_now[s].skip;
        end else if (avail[s] && (takes_now[s] != '0)) begin
          gap[s] <= gap_now[s] - 1'b1;
        end else begin
          gap[s] <= gap_now[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  // A punctured RE goes to HARQ-ACK with ACK's placeholders, and its class
  // is the one that receives the zero LLRs
  item_t                    out_item;
  uci_tag_t                 tag;
  logic                     tag_push;
  logic                     tag_ready;
  logic     [    NRE_W-1:0] sch_left;
  logic     [    NRE_W-1:0] sch_now;
  logic     [TagCountW-1:0] tag_count;

  assign out_item = stage_item[4];

  always_comb begin
    tag.job   = out_item.job;
    tag.qm    = out_item.qm;
    tag.punct = stage4_hit[StepD];
    if (stage4_hit[StepD]) begin
      tag.cls  = stage4_hit[StepC] ? UCI_CLASS_CSI2 : UCI_CLASS_SCH;
      tag.kind = out_item.ack_kind;
    end else if (stage4_hit[StepC]) begin
      tag.cls  = UCI_CLASS_CSI2;
      tag.kind = out_item.csi2_kind;
    end else if (stage4_hit[StepB]) begin
      tag.cls  = UCI_CLASS_CSI1;
      tag.kind = out_item.csi1_kind;
    end else if (stage4_hit[StepA] && out_item.ack_full) begin
      tag.cls  = UCI_CLASS_ACK;
      tag.kind = out_item.ack_kind;
    end else begin
      tag.cls  = UCI_CLASS_SCH;
      tag.kind = UCI_KIND_NONE;
    end
    sch_now      = out_item.job_first ? out_item.n_re_sch : sch_left;
    tag.sch_last = (tag.cls == UCI_CLASS_SCH) && out_item.re_end && (sch_now == NRE_W'(1));
    tag.last     = out_item.job_last && out_item.re_end;
  end

  // UL-SCH REs of the job still to come, the current one included
  always_ff @(posedge clk) begin
    if (tag_push && out_item.re_end) begin
      sch_left <= sch_now - NRE_W'(tag.cls == UCI_CLASS_SCH);
    end
  end

  assign advance  = tag_ready;
  assign tag_push = advance && stage_valid[4];

  alm_fifo #(
      .WIDTH       ($bits(uci_tag_t)),
      .DEPTH       (TagDepth),
      .FALL_THROUGH(1'b0)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_push),
      .in_ready (tag_ready),
      .in_data  (tag),
      .out_valid(tag_out.valid),
      .out_ready(tag_out.ready),
      .out_data (tag_out.data),
      .count    (tag_count)
  );

  // Fields for the UCI writer, counts for the checker
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{entry.fh, entry.uci_addr, entry.ack_bytes, entry.csi1_bytes,
                           entry.csi2_bytes, entry.hop[0].first, entry.hop[0].stop,
                           entry.layers_minus_1[0], div_done, div_remainder, plan_count,
                           tag_count, out_item.rec_first};
  // verilator lint_on UNUSEDSIGNAL

endmodule
