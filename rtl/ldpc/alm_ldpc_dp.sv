// =============================================================================
// alm_ldpc_dp.sv : LDPC datapath, memories, shifter and check lanes
// =============================================================================

module alm_ldpc_dp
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

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------

  // The memories register their enables and addresses in copies next to the
  // macro tiles, so the *_next controls below are those of the following
  // cycle. Write data is given in the cycle of the access.
  logic                                        post_re_next;
  logic       [ POST_ADDR_W-1:0]               post_raddr_next;
  logic       [           P-1:0][   APP_W-1:0] post_rdata;
  logic                                        post_we_next;
  logic       [ POST_ADDR_W-1:0]               post_waddr_next;
  logic       [           P-1:0][   APP_W-1:0] post_wdata;

  logic                                        q_re_next;
  logic       [    Q_ADDR_W-1:0]               q_raddr_next;
  logic       [           P-1:0][Q_LANE_W-1:0] q_rdata;
  logic                                        q_we_next;
  logic       [    Q_ADDR_W-1:0]               q_waddr_next;
  logic       [           P-1:0][Q_LANE_W-1:0] q_wdata;

  logic                                        check_ce_next;
  logic                                        check_we_next;
  logic       [CHECK_ADDR_W-1:0]               check_addr_next;
  check_msg_t [           P-1:0]               check_rdata;
  check_msg_t [           P-1:0]               check_wdata;

  alm_ram_1r1w #(
      .WIDTH        (P * APP_W),
      .WORDS        (POST_WORDS),
      .CONTROL_STAGE(1'b1)
  ) u_posterior (
      .clk  (clk),
      .re   (post_re_next),
      .raddr(post_raddr_next),
      .rdata(post_rdata),
      .we   (post_we_next),
      .waddr(post_waddr_next),
      .wdata(post_wdata)
  );

  alm_ram_1r1w #(
      .WIDTH        (P * Q_LANE_W),
      .WORDS        (Q_WORDS),
      .CONTROL_STAGE(1'b1)
  ) u_q (
      .clk  (clk),
      .re   (q_re_next),
      .raddr(q_raddr_next),
      .rdata(q_rdata),
      .we   (q_we_next),
      .waddr(q_waddr_next),
      .wdata(q_wdata)
  );

  alm_ram_1rw #(
      .WIDTH        (P * MSG_W),
      .WORDS        (CHECK_WORDS),
      .CONTROL_STAGE(1'b1)
  ) u_check (
      .clk  (clk),
      .ce   (check_ce_next),
      .we   (check_we_next),
      .addr (check_addr_next),
      .wdata(check_wdata),
      .rdata(check_rdata)
  );

  function automatic logic [Q_ADDR_W-1:0] q_address(logic bank, logic [POS_W-1:0] position);
    return bank ? Q_ADDR_W'(Q_BANK_WORDS) + Q_ADDR_W'(position) : Q_ADDR_W'(position);
  endfunction

  // ---------------------------------------------------------------------------
  // Read pipeline control
  // ---------------------------------------------------------------------------

  logic     [4:0] stage_valid;
  read_op_t       stage_op    [5];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[3:0], read_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_op[0] <= read_op;
    stage_op[1] <= stage_op[0];
    stage_op[2] <= stage_op[1];
    stage_op[3] <= stage_op[2];
    stage_op[4] <= stage_op[3];
  end

  assign post_re_next    = rst_n && read_valid;
  assign post_raddr_next = read_op.column;

  // ---------------------------------------------------------------------------
  // Shifter, stages 1 to 3
  // ---------------------------------------------------------------------------

  logic [P-1:0][APP_W-1:0] aligned;
  logic [ROT_W-1:0] wrap_amount;

  always_ff @(posedge clk) begin
    wrap_amount <= zc - stage_op[0].rotate;
  end

  alm_ldpc_shift #(
      .WIDTH(APP_W)
  ) u_shift (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (1'b1),
      .zc         (zc),
      .amount     (stage_op[1].rotate),
      .wrap_amount(wrap_amount),
      .in_data    (post_rdata),
      .out_data   (aligned)
  );

  // ---------------------------------------------------------------------------
  // Write phase sequencing
  // ---------------------------------------------------------------------------

  // Nothing after the read issue stalls. The last edge of a layer forms the
  // new message five cycles after its issue and starts the write phase, which
  // reads Q, adds the message and writes the posterior two cycles later, one
  // edge per cycle. The sequencer's hazard rules count on these fixed delays.

  logic             form;
  logic             form_next;
  logic             phase_active;
  logic [POS_W-1:0] phase_position;
  logic [POS_W-1:0] phase_last;
  logic             phase_bank;
  logic [ROW_W-1:0] phase_row;
  logic             phase_active_next;
  logic [POS_W-1:0] phase_position_next;
  logic [POS_W-1:0] phase_last_next;
  logic             phase_bank_next;
  logic [ROW_W-1:0] phase_row_next;
  logic [COL_W-1:0] layer_columns       [Q_WORDS];

  logic             fetch_valid;
  logic [POS_W-1:0] fetch_position;
  logic             fetch_bank;
  logic [ROW_W-1:0] fetch_row;
  logic             fetch_valid_next;
  logic [POS_W-1:0] fetch_position_next;
  logic             fetch_bank_next;

  logic             update_valid;
  logic             update_first;
  logic             update_last;
  logic [POS_W-1:0] update_position;
  logic [COL_W-1:0] update_column;

  logic             store_valid;
  logic             store_last;

  assign form      = stage_valid[4] && !stage_op[4].readout && stage_op[4].last;
  assign form_next = rst_n && stage_valid[3] && !stage_op[3].readout && stage_op[3].last;

  always_comb begin
    phase_active_next   = phase_active;
    phase_position_next = phase_position;
    phase_last_next     = phase_last;
    phase_bank_next     = phase_bank;
    phase_row_next      = phase_row;
    if (form) begin
      phase_active_next   = (stage_op[4].position != '0);
      phase_position_next = POS_W'(1);
      phase_last_next     = stage_op[4].position;
      phase_bank_next     = stage_op[4].bank;
      phase_row_next      = stage_op[4].row;
    end else if (phase_active) begin
      phase_active_next   = (phase_position != phase_last);
      phase_position_next = phase_position + 1'b1;
    end
    if (!rst_n) begin
      phase_active_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    phase_active   <= phase_active_next;
    phase_position <= phase_position_next;
    phase_last     <= phase_last_next;
    phase_bank     <= phase_bank_next;
    phase_row      <= phase_row_next;
  end

  // Columns of the layers in flight, by Q address
  always_ff @(posedge clk) begin
    if (stage_valid[4] && !stage_op[4].readout) begin
      layer_columns[q_address(stage_op[4].bank, stage_op[4].position)] <= stage_op[4].column;
    end
  end

  function automatic logic [COL_W-1:0] layer_column(logic [COL_W-1:0] columns[Q_WORDS],
                                                    logic [Q_ADDR_W-1:0] address);
    return (address < Q_ADDR_W'(Q_WORDS)) ? columns[address] : '0;
  endfunction

  assign fetch_valid         = form || phase_active;
  assign fetch_position      = form ? '0 : phase_position;
  assign fetch_bank          = form ? stage_op[4].bank : phase_bank;
  assign fetch_row           = form ? stage_op[4].row : phase_row;

  assign fetch_valid_next    = form_next || phase_active_next;
  assign fetch_position_next = form_next ? '0 : phase_position_next;
  assign fetch_bank_next     = form_next ? stage_op[3].bank : phase_bank_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
      store_valid  <= 1'b0;
    end else begin
      update_valid <= fetch_valid;
      store_valid  <= update_valid;
    end
  end

  always_ff @(posedge clk) begin
    update_first    <= (fetch_position == '0);
    update_last     <= form ? (stage_op[4].position == '0) : (phase_position == phase_last);
    update_position <= fetch_position;
    update_column   <= layer_column(layer_columns, q_address(fetch_bank, fetch_position));
    store_last      <= update_last;
  end

  // ---------------------------------------------------------------------------
  // Q memory
  // ---------------------------------------------------------------------------

  assign q_we_next    = rst_n && stage_valid[3] && !stage_op[3].readout;
  assign q_waddr_next = q_address(stage_op[3].bank, stage_op[3].position);
  assign q_re_next    = fetch_valid_next;
  assign q_raddr_next = q_address(fetch_bank_next, fetch_position_next);

  // ---------------------------------------------------------------------------
  // Check memory
  // ---------------------------------------------------------------------------

  // The sequencer keeps a layer's first read off the cycle of a message write
  logic check_read_next;
  logic check_write_next;

  assign check_read_next  = rst_n && read_valid && read_op.first && !read_op.readout;
  assign check_write_next = rst_n && fetch_valid && (fetch_position == '0);
  assign check_ce_next    = check_read_next || check_write_next;
  assign check_we_next    = check_write_next;
  assign check_addr_next  = check_write_next ? fetch_row : read_op.row;

  // ---------------------------------------------------------------------------
  // Check lanes
  // ---------------------------------------------------------------------------

  logic [P-1:0][APP_W-1:0] lane_posterior_new;
  logic [P-1:0]            lane_sign_changed;
  logic [P-1:0]            lane_parity;
  logic [P-1:0]            lane_active;

  for (genvar i = 0; i < P; i++) begin : g_lane
    assign lane_active[i] = (ZC_CMP_W'(i) < ZC_CMP_W'(zc));

    alm_ldpc_check_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .ms_offset      (ms_offset),
        .old_load       (stage_valid[1] && stage_op[1].first && !stage_op[1].readout),
        .old_word       (check_rdata[i]),
        .old_position   (stage_op[2].position),
        .old_zero       (stage_op[2].first_iteration),
        .track_valid    (stage_valid[3] && !stage_op[3].readout),
        .track_first    (stage_op[3].first),
        .track_position (stage_op[3].position),
        .posterior      (aligned[i]),
        .q_word         (q_wdata[i]),
        .form           (form),
        .new_word       (check_wdata[i]),
        .update_valid   (update_valid),
        .update_first   (update_first),
        .update_position(update_position),
        .q_read         (q_rdata[i]),
        .posterior_new  (lane_posterior_new[i]),
        .sign_changed   (lane_sign_changed[i]),
        .parity         (lane_parity[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Copy-in
  // ---------------------------------------------------------------------------

  logic                           copy_stage_valid;
  logic                           copy_stage_zero;
  logic [ZC_CMP_W-1:0]            copy_stage_fill_from;
  logic [       P-1:0][LLR_W-1:0] copy_stage_llr;
  logic [       P-1:0][APP_W-1:0] copy_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_stage_valid <= 1'b0;
    end else begin
      copy_stage_valid <= copy_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid) begin
      copy_stage_zero      <= copy_op.zero;
      copy_stage_fill_from <= copy_op.fill_from;
      copy_stage_llr       <= copy_llr;
    end
  end

  // Filler lanes start at +511 and lanes at or above zc hold zero
  for (genvar i = 0; i < P; i++) begin : g_copy
    always_comb begin
      if (!lane_active[i]) begin
        copy_word[i] = '0;
      end else if (ZC_CMP_W'(i) >= copy_stage_fill_from) begin
        copy_word[i] = APP_MAX;
      end else if (copy_stage_zero) begin
        copy_word[i] = '0;
      end else begin
        copy_word[i] = APP_W'($signed(copy_stage_llr[i]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Posterior writes
  // ---------------------------------------------------------------------------

  assign post_we_next    = rst_n && (copy_valid || update_valid);
  assign post_waddr_next = copy_valid ? copy_op.column : update_column;
  assign post_wdata      = copy_stage_valid ? copy_word : lane_posterior_new;

  // Writes are announced a cycle early. A read issued in the cycle of the
  // write reaches the memory one cycle after it.
  assign write_valid     = update_valid;
  assign write_column    = update_column;

  // ---------------------------------------------------------------------------
  // Layer results
  // ---------------------------------------------------------------------------

  logic store_first;
  logic any_changed;
  logic changed_before;
  logic changed_so_far;

  always_ff @(posedge clk) begin
    store_first <= update_first;
  end

  assign any_changed    = |(lane_sign_changed & lane_active);
  assign changed_so_far = (store_first ? 1'b0 : changed_before) | any_changed;

  always_ff @(posedge clk) begin
    if (store_valid) begin
      changed_before <= changed_so_far;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_done <= 1'b0;
    end else begin
      layer_done <= store_valid && store_last;
    end
  end

  always_ff @(posedge clk) begin
    if (store_valid && store_last) begin
      layer_parity_ok    <= !(|(lane_parity & lane_active));
      layer_sign_changed <= changed_so_far;
    end
  end

  // ---------------------------------------------------------------------------
  // Readout
  // ---------------------------------------------------------------------------

  assign readout_valid = stage_valid[3] && stage_op[3].readout;

  for (genvar i = 0; i < P; i++) begin : g_readout
    assign readout_bits[i] = aligned[i][APP_W-1];
  end

endmodule
