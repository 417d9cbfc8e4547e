// =============================================================================
// alm_soft_demap.sv : max-log soft demapper, pi/2-BPSK to 256-QAM
// =============================================================================

// Each component is folded as z(l+1) = 2^(n-l-1) A - |z(l)| with z(0) the
// sample, so level l carries bit 2l (I) or 2l+1 (Q) as the sign bit of a
// 2^(n-l)-level PAM. The max-log distance of that sign bit is
// sign(z) (t+1) (|z| - t A) with t = min(floor(|z| / 2A), 2^(n-l-1) - 1).
// A pi/2-BPSK symbol enters the I lane of its symbol as D = I + Q or Q - I,
// by the parity of its codeword symbol, and then runs as a QPSK bit, whose
// distance term is the value itself.
module alm_soft_demap
  import alm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_rd_if.reader    slot_rd,
          alm_slot_view_if.monitor slot_view,
          alm_stream_if.sink       sym_in,
          alm_stream_if.source     llr_out
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------

  localparam int Symbols = 2;
  localparam int Comps = 2;
  localparam int Levels = 4;
  localparam int Mods = 4;
  localparam int MaxT = 7;
  localparam int ZW = SAMPLE_W + 1;
  localparam int MagW = SAMPLE_W + 1;
  localparam int TW = 3;
  localparam int ProdW = MagW + 2;
  localparam int VW = ProdW + SCALE_W;
  localparam int RoundBits = 12;
  localparam int RoundW = VW - RoundBits + 1;
  localparam int Stages = 9;
  localparam int OutDepth = 2;
  localparam int OutCountW = $clog2(OutDepth + 1);

  // Constellation spacing A per modulation, 8192 being amplitude 1.0
  localparam int SpacingQpsk = 5793;
  localparam int Spacing16Qam = 2591;
  localparam int Spacing64Qam = 1264;
  localparam int Spacing256 = 628;

  typedef logic [1:0] mod_t;
  typedef logic signed [ZW-1:0] z_t;
  typedef logic [MagW-1:0] mag_t;

  function automatic int spacing(mod_t mod);
    unique case (mod)
      2'd0:    return SpacingQpsk;
      2'd1:    return Spacing16Qam;
      2'd2:    return Spacing64Qam;
      default: return Spacing256;
    endcase
  endfunction

  // fold height that produces level l: 2^(n-l) A, n = mod + 1 bits per component
  function automatic z_t fold_height(mod_t mod, int level);
    z_t height;
    height = '0;
    for (int m = 0; m < Mods; m++) begin
      if ((mod == mod_t'(m)) && (level >= 1) && (level <= m)) begin
        height = z_t'(spacing(mod_t'(m)) << (m + 1 - level));
      end
    end
    return height;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  logic                                   advance;
  logic                                   out_ready;
  logic      [OutCountW-1:0]              out_count;
  logic      [   Stages-1:0]              stage_valid;
  job_tag_t                               stage_job    [ Stages];
  logic      [          1:0]              stage_count  [ Stages];
  logic                                   stage_last   [ Stages];
  mod_t                                   stage_mod    [ Stages];
  logic      [   CLIP_W-1:0]              stage_clip   [ Stages];
  logic      [   Stages-1:0]              stage_bpsk;
  logic      [  Symbols-1:0][SCALE_W-1:0] stage_scale  [ Stages];
  logic      [          2:1]              in_qm;
  logic      [   CLIP_W-1:0]              in_clip;
  logic                                   in_bpsk;
  logic                                   in_take;
  logic                                   packet_odd;
  logic      [  Symbols-1:0]              symbol_odd;
  z_t                                     bpsk_distance[Symbols];
  sym_beat_t                              in_beat;
  llr_beat_t                              beat;

  assign advance      = !stage_valid[Stages-1] || out_ready;
  assign sym_in.ready = advance && rst_n;
  assign in_beat      = sym_in.data;
  assign slot_rd.slot = tag_slot(in_beat.job);
  assign in_qm        = slot_rd.fields.qm[2:1];
  assign in_clip      = slot_rd.fields.llr_clip;
  assign in_bpsk      = (slot_rd.fields.qm == 4'd1);
  assign in_take      = sym_in.valid && sym_in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[Stages-2:0], sym_in.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_job[0]   <= in_beat.job;
      stage_count[0] <= in_beat.count;
      stage_last[0]  <= in_beat.last;
      stage_mod[0]   <= in_bpsk ? mod_t'(0) : mod_t'(in_qm[2:1] - 1'b1);
      stage_bpsk[0]  <= in_bpsk;
      stage_clip[0]  <= in_clip;
      stage_scale[0] <= in_beat.scale;
      for (int s = 1; s < Stages; s++) begin
        stage_job[s]   <= stage_job[s-1];
        stage_count[s] <= stage_count[s-1];
        stage_last[s]  <= stage_last[s-1];
        stage_mod[s]   <= stage_mod[s-1];
        stage_bpsk[s]  <= stage_bpsk[s-1];
        stage_clip[s]  <= stage_clip[s-1];
        stage_scale[s] <= stage_scale[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // pi/2-BPSK distance terms
  // ---------------------------------------------------------------------------

  // Symbol j of a packet is codeword symbol SCR_OFFSET + j. The parity of j
  // is kept over the packet's beats, so a beat's symbols count from its first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_odd <= 1'b0;
    end else if (in_take) begin
      packet_odd <= !in_beat.last && (packet_odd ^ in_beat.count[0]);
    end
  end

  // Both sums are formed ahead of the parity, which comes from the slot read.
  // D spans -65536 to 65535 and fills the 17-bit lane value, and |D| up to
  // 2^16 still fits the magnitude, the slope product and the scale product.
  for (genvar s = 0; s < Symbols; s++) begin : g_bpsk
    z_t sum;
    z_t difference;

    assign sum = z_t'($signed(in_beat.sample_i[s])) + z_t'($signed(in_beat.sample_q[s]));
    assign difference = z_t'($signed(in_beat.sample_q[s])) - z_t'($signed(in_beat.sample_i[s]));
    assign symbol_odd[s] = slot_rd.fields.scr_offset[0] ^ packet_odd ^ 1'(s);
    assign bpsk_distance[s] = symbol_odd[s] ? difference : sum;
  end

  // Padding needs no mark here, because a padded symbol has scale zero, and
  // only the parity of SCR_OFFSET matters
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pad;
  logic unused_offset;
  assign unused_pad    = in_beat.pad;
  assign unused_offset = ^slot_rd.fields.scr_offset[SCR_OFFSET_W-1:1];
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Segment tables shared by all lanes
  // ---------------------------------------------------------------------------

  // segment_bound[j] = 2jA, segment_top[l] = 2^(n-l-1) - 1 and
  // segment_offset[t] = t (t+1) A for the modulation of stages 4 and 5
  z_t               segment_bound [MaxT+1];
  logic [   TW-1:0] segment_top   [Levels];
  logic [ProdW-1:0] segment_offset[MaxT+1];

  always_comb begin
    for (int j = 0; j <= MaxT; j++) begin
      segment_bound[j]  = '0;
      segment_offset[j] = '0;
      for (int m = 0; m < Mods; m++) begin
        if (stage_mod[3] == mod_t'(m)) begin
          segment_bound[j] = z_t'(2 * j * spacing(mod_t'(m)));
        end
        if (stage_mod[4] == mod_t'(m)) begin
          segment_offset[j] = ProdW'(j * (j + 1) * spacing(mod_t'(m)));
        end
      end
    end
    for (int l = 0; l < Levels; l++) begin
      segment_top[l] = '0;
      for (int m = 0; m < Mods; m++) begin
        if ((stage_mod[3] == mod_t'(m)) && (l <= m)) begin
          segment_top[l] = TW'((1 << (m - l)) - 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath, one lane per symbol, component and level
  // ---------------------------------------------------------------------------

  logic signed [LLR_W-1:0] lane_llr[Symbols][Comps][Levels];

  for (genvar s = 0; s < Symbols; s++) begin : g_symbol
    for (genvar c = 0; c < Comps; c++) begin : g_comp

      z_t fold[4][Levels];
      z_t sample;
      logic signed [SAMPLE_W-1:0] raw_sample;

      assign raw_sample = (c == 0) ? in_beat.sample_i[s] : in_beat.sample_q[s];
      assign sample     = ((c == 0) && in_bpsk) ? bpsk_distance[s] : z_t'(raw_sample);

      // stages 0 to 3: input and folds
      always_ff @(posedge clk) begin
        if (advance) begin
          fold[0][0] <= sample;
          for (int l = 1; l < Levels; l++) begin
            fold[0][l] <= '0;
          end
          for (int k = 1; k < 4; k++) begin
            for (int l = 0; l < Levels; l++) begin
              if (l == k) begin
                fold[k][l] <= fold_step(fold[k-1][k-1], fold_height(stage_mod[k-1], k));
              end else begin
                fold[k][l] <= fold[k-1][l];
              end
            end
          end
        end
      end

      for (genvar l = 0; l < Levels; l++) begin : g_level

        mag_t               magnitude;
        logic [     TW-1:0] segment;
        logic [  ProdW-1:0] product;
        logic [  ProdW-1:0] offset;
        logic [  ProdW-1:0] distance;
        logic [     VW-1:0] weighted;
        logic [        3:0] negative;

        // Each lane keeps its own copy of the scale for stage 7. A shared
        // register drove the recoding of all eight multipliers of a symbol
        // and missed the clock, so the copies must not be merged.
        (* keep *) logic [SCALE_W-1:0] lane_scale;

        // stage 4: magnitude and segment
        always_ff @(posedge clk) begin
          if (advance) begin
            magnitude   <= magnitude_of(fold[3][l]);
            negative[0] <= fold[3][l] < 0;
            segment     <= segment_of(fold[3][l], 2'(l));
          end
        end

        // stage 5: slope times magnitude, offset t (t+1) A
        always_ff @(posedge clk) begin
          if (advance) begin
            product     <= ProdW'(magnitude) * ProdW'({1'b0, segment} + 1'b1);
            offset      <= segment_offset[segment];
            negative[1] <= negative[0];
          end
        end

        // stage 6: distance term
        always_ff @(posedge clk) begin
          if (advance) begin
            distance    <= product - offset;
            lane_scale  <= stage_scale[5][s];
            negative[2] <= negative[1];
          end
        end

        // stage 7: scale
        always_ff @(posedge clk) begin
          if (advance) begin
            weighted    <= VW'(distance) * VW'(lane_scale);
            negative[3] <= negative[2];
          end
        end

        // stage 8: round, clip and sign
        always_ff @(posedge clk) begin
          if (advance) begin
            lane_llr[s][c][l] <= round_clip(weighted, negative[3], stage_clip[7]);
          end
        end

      end
    end
  end

  function automatic z_t fold_step(z_t z, z_t height);
    return (z < 0) ? height + z : height - z;
  endfunction

  function automatic mag_t magnitude_of(z_t z);
    return (z < 0) ? mag_t'(-z) : mag_t'(z);
  endfunction

  // Thresholds 2jA are compared against the signed value to keep the
  // absolute value off this path.
  function automatic logic [TW-1:0] segment_of(z_t z, logic [1:0] level);
    logic [TW-1:0] t;
    t = '0;
    for (int j = 1; j <= MaxT; j++) begin
      if ((TW'(j) <= segment_top[level])
          && ((z >= segment_bound[j]) || (z <= -segment_bound[j]))) begin
        t = TW'(j);
      end
    end
    return t;
  endfunction

  function automatic logic signed [LLR_W-1:0] round_clip(logic [VW-1:0] v, logic negative_v,
                                                         logic [CLIP_W-1:0] clip);
    logic [RoundW-1:0] level;
    logic [CLIP_W-1:0] magnitude;
    level     = RoundW'(({1'b0, v} + (VW + 1)'(1 << (RoundBits - 1))) >> RoundBits);
    magnitude = (level > RoundW'(clip)) ? clip : level[CLIP_W-1:0];
    return negative_v ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction

  // ---------------------------------------------------------------------------
  // Output order
  // ---------------------------------------------------------------------------

  // LLR k of symbol s goes to lane s * Qm + k, bit k taken from component
  // k mod 2 and level k / 2. A pi/2-BPSK symbol s gives lane s.
  always_comb begin
    beat         = '0;
    beat.job     = stage_job[Stages-1];
    beat.last    = stage_last[Stages-1];
    beat.symbols = stage_count[Stages-1];
    beat.count   = FE_CNT_W'({stage_mod[Stages-1], 1'b0}) + FE_CNT_W'(2);
    if (stage_bpsk[Stages-1]) begin
      beat.count = FE_CNT_W'(stage_count[Stages-1]);
    end else if (stage_count[Stages-1] == 2'd2) begin
      beat.count = beat.count << 1;
    end
    if (stage_bpsk[Stages-1]) begin
      for (int s = 0; s < Symbols; s++) begin
        if (2'(s) < stage_count[Stages-1]) begin
          beat.llr[s] = lane_llr[s][0][0];
        end
      end
    end else begin
      for (int m = 0; m < Mods; m++) begin
        if (stage_mod[Stages-1] == mod_t'(m)) begin
          for (int s = 0; s < Symbols; s++) begin
            for (int k = 0; k < 2 * (m + 1); k++) begin
              if (2'(s) < stage_count[Stages-1]) begin
                beat.llr[s*2*(m+1)+k] = lane_llr[s][k%2][k/2];
              end
            end
          end
        end
      end
    end
  end

  alm_fifo #(
      .WIDTH       ($bits(llr_beat_t)),
      .DEPTH       (OutDepth),
      .FALL_THROUGH(1'b0)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[Stages-1]),
      .in_ready (out_ready),
      .in_data  (beat),
      .out_valid(llr_out.valid),
      .out_ready(llr_out.ready),
      .out_data (llr_out.data),
      .count    (out_count)
  );

  // Occupancy is not needed, the handshake carries everything
  // verilator lint_off UNUSEDSIGNAL
  logic unused_out_count;
  assign unused_out_count = ^out_count;
  // verilator lint_on UNUSEDSIGNAL

endmodule
