// =============================================================================
// alm_uci_segments.sv : UCI class lines, segments and line buffer
// =============================================================================

// The buffer is four segments of SEGMENT_BEATS lines. Each class fills a
// segment of its own, and a segment holds exactly one burst, so the segment
// that no class is filling is the one that keeps the writes moving.
module alm_uci_segments
  import alm_pkg::*;
#(
    parameter  int SEGMENT_BEATS = BURST_BEATS,
    localparam int Classes       = 3,
    localparam int Segments      = 4,
    localparam int SegmentW      = 2,
    localparam int LineShift     = $clog2(AXI_DATA_W / 8),
    localparam int FillW         = LineShift,
    localparam int LineAddrW     = AXI_ADDR_W - LineShift,
    localparam int LinesW        = UCI_BYTES_W - LineShift + 1,
    localparam int SegBeatW      = $clog2(SEGMENT_BEATS),
    localparam int SegCountW     = $clog2(SEGMENT_BEATS + 1),
    localparam int RamAddrW      = SegmentW + SegBeatW
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
           alm_stream_if.sink                                   uci_in,
    // job intake
    input  logic                                                job_run,
    input  logic                                                job_place,
    input  logic              [    SLOT_W-1:0]                  job_slot,
    input  logic              [ LineAddrW-1:0]                  job_base,
    input  logic              [   Classes-1:0][UCI_BYTES_W-1:0] job_bytes,
    input  logic              [    LinesW-1:0]                  csi1_offset,
    input  logic              [    LinesW-1:0]                  csi2_offset,
    output logic              [   Classes-1:0]                  active,
    // queued segments
    output logic                                                write_queue,
    output logic              [  SegmentW-1:0]                  write_seg,
    output logic                                                allocate,
    output logic              [  SegmentW-1:0]                  free_seg,
    output logic              [  Segments-1:0][  LineAddrW-1:0] seg_line,
    output logic              [  Segments-1:0][  SegCountW-1:0] seg_beats,
    output logic              [  Segments-1:0][     SLOT_W-1:0] seg_slot,
    output logic              [  Segments-1:0]                  seg_final,
    output logic              [  Segments-1:0][      FillW-1:0] seg_tail,
    // burst reads
    input  logic                                                reading,
    input  logic                                                read_go,
    input  logic                                                read_last,
    input  logic              [  SegmentW-1:0]                  read_seg,
    input  logic              [  SegBeatW-1:0]                  read_beat,
    input  logic              [  RamAddrW-1:0]                  read_addr,
    input  logic              [  Segments-1:0]                  seg_free,
    output logic              [AXI_DATA_W-1:0]                  read_data
);

  // verilog_format: off
  localparam int Csi2       = 2;
  localparam int LineBytes  = AXI_DATA_W / 8;
  localparam int PageLineW  = 12 - LineShift;
  localparam int Words      = Segments * SEGMENT_BEATS;
  localparam int SpanBytes  = LineBytes + FE_LLRS;
  // verilog_format: on

  // ===========================================================================
  // Class and segment state
  // ===========================================================================

  logic      [  LineAddrW-1:0]               class_line  [Classes];
  logic      [UCI_BYTES_W-1:0]               class_left  [Classes];
  logic      [      FillW-1:0]               class_fill  [Classes];
  logic      [      FillW-1:0]               class_tail  [Classes];
  logic      [ AXI_DATA_W-1:0]               class_word  [Classes];
  logic      [    Classes-1:0]               has_segment;
  logic      [    Classes-1:0]               class_open;
  logic      [    Classes-1:0][SegmentW-1:0] class_seg;
  logic      [   Segments-1:0]               seg_used;

  // ===========================================================================
  // Input beats
  // ===========================================================================

  uci_beat_t                                 beat;
  logic                                      beat_valid;
  logic                                      beat_take;
  logic      [    Classes-1:0]               in_onehot;
  logic      [    Classes-1:0]               beat_onehot;
  logic                                      beat_zero;

  // The class is decoded before the skid register, so the selects below start
  // from a register rather than from the encoded field. SCH decodes to no class.
  // A punctured beat decodes to HARQ-ACK, which takes its LLRs, and carries a
  // flag for the zeros of CSI part 2.
  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      in_onehot[c] = uci_in.data.punct ? (c == 0) : (uci_in.data.cls == uci_class_t'(c + 1));
    end
  end

  alm_skid #(
      .WIDTH(1 + Classes + $bits(uci_beat_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (uci_in.valid),
      .in_ready (uci_in.ready),
      .in_data  ({uci_in.data.punct, in_onehot, uci_in.data}),
      .out_valid(beat_valid),
      .out_ready(beat_take),
      .out_data ({beat_zero, beat_onehot, beat})
  );

  logic [          1:0]      beat_class;
  logic                      beat_known;
  logic [    FillW-1:0]      fill;
  logic [    FillW-1:0]      fill_sum;
  logic                      beat_spill;
  logic                      beat_ending;
  logic                      beat_final;
  logic                      beat_word;
  logic [  Classes-1:0]      flush_mask;
  logic [  Classes-1:0]      flush_onehot;
  logic                      flush_pending;
  logic [          1:0]      write_class;
  logic                      direct_write;
  logic                      flush_write;
  logic [SpanBytes-1:0][7:0] placed;
  logic [SpanBytes-1:0][7:0] merged;

  // The beat's job tag is checked by the bound checker only, and its class
  // arrives decoded
  logic                      unused_beat_fields;
  assign unused_beat_fields = ^{beat.job, beat.cls, beat.punct};

  // A beat of the SCH class or of a class whose bytes have all arrived is
  // taken and dropped (the checker flags it). Such a class stays active until
  // its last line is written.
  assign beat_class = {beat_onehot[2], beat_onehot[1]};

  // Per-class decisions
  logic [Classes-1:0] class_spill;
  logic [Classes-1:0] class_ending;
  logic [Classes-1:0] class_final;
  logic [Classes-1:0] class_closing;
  logic [Classes-1:0] class_behind;
  logic [Classes-1:0] class_room;
  logic [Classes-1:0] line_ready;
  logic [Classes-1:0] last_ready;
  logic [Classes-1:0] class_stall;
  logic [    FillW:0] class_sum     [Classes];

  // Every class works out its line decisions from its own registers, and the
  // decoded class only picks the result, to keep the class bits at the end of
  // the fill arithmetic. A class behind the read may write a line the read has
  // passed, but not one that queues the segment.
  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      class_sum[c] = (FillW + 1)'(class_fill[c]) + (FillW + 1)'(beat.count);
      class_spill[c] = class_sum[c][FillW];
      class_ending[c] = (UCI_BYTES_W'(beat.count) >= class_left[c]);
      class_final[c] = class_ending[c] && (class_sum[c] <= (FillW + 1)'(LineBytes));
      class_closing[c] = (seg_beats[class_seg[c]] == SegCountW'(SEGMENT_BEATS - 1))
                         || (class_line[c][PageLineW-1:0] == '1);
      line_ready[c] = has_segment[c] && (!class_behind[c] || (class_room[c] && !class_closing[c]));
      last_ready[c] = has_segment[c] && !class_behind[c];
      class_stall[c]   = class_open[c] && ((class_spill[c] && !line_ready[c])
                                           || (class_ending[c] && !last_ready[c]));
    end
  end

  // The class registers are read through one-hot selects, because a two-bit
  // index into three entries could read past the end
  logic [    Classes-1:0] write_onehot;
  logic [      FillW-1:0] beat_fill;
  logic [UCI_BYTES_W-1:0] beat_left;
  logic [ AXI_DATA_W-1:0] beat_word_q;
  logic [ AXI_DATA_W-1:0] flush_word;
  logic [   SegmentW-1:0] write_class_seg;
  logic [      FillW-1:0] write_class_tail;

  always_comb begin
    beat_fill        = '0;
    beat_left        = '0;
    beat_word_q      = '0;
    flush_word       = '0;
    write_class_seg  = '0;
    write_class_tail = '0;
    for (int c = 0; c < Classes; c++) begin
      if (beat_onehot[c]) begin
        beat_fill   = class_fill[c];
        beat_left   = class_left[c];
        beat_word_q = class_word[c];
      end
      if (flush_onehot[c]) begin
        flush_word = class_word[c];
      end
      if (write_onehot[c]) begin
        write_class_seg  = class_seg[c];
        write_class_tail = class_tail[c];
      end
    end
  end

  assign beat_known = |(class_open & beat_onehot);
  assign fill = beat_fill;
  assign fill_sum = fill + FillW'(beat.count);
  assign beat_spill = |(beat_onehot & class_spill);
  assign beat_ending = |(beat_onehot & class_ending);
  assign beat_final = |(beat_onehot & class_final);
  assign beat_word = beat_known && (beat_spill || beat_ending);

  // Bytes of the beat placed after the class's partial line
  always_comb begin
    placed = (SpanBytes * 8)'(beat.llr) << (8 * fill);
    merged = placed;
    for (int index = 0; index < LineBytes; index++) begin
      if (FillW'(index) < fill) begin
        merged[index] = beat_word_q[8*index+:8];
      end
    end
  end

  // ===========================================================================
  // Zeros of a punctured beat
  // ===========================================================================

  // A line that the zeros complete waits in the held-line register and is
  // written in a later cycle without another line write. CSI part 2 lines
  // are written in order, so while a line is held, the next CSI part 2 line
  // is held in its place as the first is written.
  logic                  zero_known;
  logic                  zero_line;
  logic [AXI_DATA_W-1:0] zero_word;
  logic                  held_valid;
  logic [AXI_DATA_W-1:0] held_data;
  logic                  held_final;
  logic                  held_ready;
  logic                  held_write;
  logic                  held_load;
  logic                  defer;
  logic                  held_stall;

  assign zero_known = beat_zero && class_open[Csi2];
  assign zero_line  = zero_known && (class_spill[Csi2] || class_ending[Csi2]);

  always_comb begin
    for (int index = 0; index < LineBytes; index++) begin
      zero_word[8*index+:8] = (FillW'(index) < class_fill[Csi2]) ? class_word[Csi2][8*index+:8] : 8'd0;
    end
  end

  assign held_ready = held_final ? last_ready[Csi2] : line_ready[Csi2];
  assign defer = held_valid && beat_onehot[Csi2];
  assign held_stall = held_valid && (zero_line || (defer && beat_word))
                      && (!held_ready || (beat_zero && beat_word));

  assign beat_take  = beat_valid && job_run && (class_open != '0) && !flush_pending
                      && !(|(class_stall & beat_onehot)) && !held_stall;
  assign held_load = beat_take && (zero_line || (defer && beat_word));

  // ===========================================================================
  // Line writes into the buffer
  // ===========================================================================

  logic                  write;
  logic [AXI_DATA_W-1:0] write_data;
  logic                  write_final;

  // One line write per cycle: the beat's own line first, then the held line,
  // then the last line of a class whose final beat spilled over. The writing
  // class is chosen without the beat's take, which is late in the cycle, so
  // the held line also gives way to a beat that would write but waits.
  logic                  beat_wants;

  assign flush_pending = (flush_mask != '0);
  assign flush_onehot = flush_mask & ~(flush_mask - 1'b1);
  assign beat_wants = beat_valid && job_run && beat_word && !defer && !held_stall && !flush_pending;
  assign direct_write = beat_take && beat_word && !defer;
  assign held_write = held_valid && held_ready && !beat_wants;
  assign flush_write = flush_pending && !held_valid && |(last_ready & flush_onehot);

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      if (beat_wants) begin
        write_onehot[c] = beat_onehot[c];
      end else if (held_valid) begin
        write_onehot[c] = (c == Csi2);
      end else begin
        write_onehot[c] = flush_onehot[c];
      end
    end
  end

  assign write = direct_write || held_write || flush_write;
  assign write_class = {write_onehot[2], write_onehot[1]};
  assign write_data = beat_wants ? AXI_DATA_W'(merged) : (held_valid ? held_data : flush_word);
  assign write_final = beat_wants ? beat_final : (held_valid ? held_final : 1'b1);
  assign write_seg = write_class_seg;

  // A segment leaves for writing when full, at its class's end, or at a page end
  assign write_queue = write && (write_final || |(write_onehot & class_closing));

  // Class registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= '0;
      class_open <= '0;
      flush_mask <= '0;
      held_valid <= 1'b0;
    end else begin
      if (job_place) begin
        for (int c = 0; c < Classes; c++) begin
          active[c]     <= (job_bytes[c] != '0);
          class_open[c] <= (job_bytes[c] != '0);
        end
      end
      if (beat_take && beat_known && beat_ending) begin
        class_open[beat_class] <= 1'b0;
        if (!beat_final) begin
          flush_mask[beat_class] <= 1'b1;
        end else if (!defer) begin
          active[beat_class] <= 1'b0;
        end
      end
      if (held_write) begin
        held_valid <= 1'b0;
        if (held_final) begin
          active[Csi2] <= 1'b0;
        end
      end
      if (held_load) begin
        held_valid <= 1'b1;
      end
      if (beat_take && zero_known && class_ending[Csi2]) begin
        class_open[Csi2] <= 1'b0;
        if (!class_final[Csi2]) begin
          flush_mask[Csi2] <= 1'b1;
        end
      end
      for (int c = 0; c < Classes; c++) begin
        if (flush_write && flush_onehot[c]) begin
          active[c]     <= 1'b0;
          flush_mask[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_load) begin
      held_data  <= beat_zero ? zero_word : AXI_DATA_W'(merged);
      held_final <= class_final[Csi2];
    end
  end

  always_ff @(posedge clk) begin
    if (job_place) begin
      class_line[0] <= job_base;
      class_line[1] <= job_base + LineAddrW'(csi1_offset);
      class_line[2] <= job_base + LineAddrW'(csi2_offset);
      for (int c = 0; c < Classes; c++) begin
        class_left[c] <= job_bytes[c];
        class_fill[c] <= '0;
        class_tail[c] <= job_bytes[c][FillW-1:0];
      end
    end else begin
      if (beat_take && beat_known) begin
        class_left[beat_class] <= beat_ending ? '0 : beat_left - UCI_BYTES_W'(beat.count);
        class_fill[beat_class] <= fill_sum;
        if (beat_spill) begin
          class_word[beat_class] <= AXI_DATA_W'(merged[SpanBytes-1:LineBytes]);
        end else begin
          class_word[beat_class] <= AXI_DATA_W'(merged[LineBytes-1:0]);
        end
      end
      if (beat_take && zero_known) begin
        class_left[Csi2] <= class_ending[Csi2] ? '0 : class_left[Csi2] - UCI_BYTES_W'(beat.count);
        class_fill[Csi2] <= class_fill[Csi2] + FillW'(beat.count);
        class_word[Csi2] <= class_spill[Csi2] ? '0 : zero_word;
      end
      for (int c = 0; c < Classes; c++) begin
        if (write && write_onehot[c]) begin
          class_line[c] <= class_line[c] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Segment allocation
  // ===========================================================================

  logic               free_any;
  logic [Classes-1:0] want;
  logic               renew;
  logic [        1:0] alloc_class;

  // A segment whose burst is still being read is taken only when no other
  // segment is free, because its class cannot end there until the read does
  always_comb begin
    free_any = 1'b0;
    free_seg = '0;
    for (int s = Segments - 1; s >= 0; s--) begin
      if (!seg_used[s]) begin
        free_any = 1'b1;
        free_seg = SegmentW'(s);
      end
    end
    for (int s = Segments - 1; s >= 0; s--) begin
      if (!seg_used[s] && !(reading && (read_seg == SegmentW'(s)))) begin
        free_seg = SegmentW'(s);
      end
    end
  end

  // The writing class takes the next segment in the cycle its own leaves,
  // ahead of classes still waiting.
  assign want  = job_run ? (active & ~has_segment) : '0;
  assign renew = write_queue && !write_final;

  always_comb begin
    alloc_class = write_class;
    if (!renew) begin
      for (int c = Classes - 1; c >= 0; c--) begin
        if (want[c]) begin
          alloc_class = 2'(c);
        end
      end
    end
  end

  assign allocate = free_any && (renew || (want != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_segment <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (allocate && (alloc_class == 2'(c))) begin
          has_segment[c] <= 1'b1;
        end else if (write_queue && (write_class == 2'(c))) begin
          has_segment[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      class_seg[alloc_class] <= free_seg;
    end
  end

  // A class that takes the segment being read stays behind the read until its
  // last line is read. Both outcomes of this cycle's line write are compared
  // ahead, so the late write only selects the room flag of the next cycle.
  logic [SegCountW:0] lines_now [Classes];
  logic [SegCountW:0] read_next;
  logic [Classes-1:0] room_keep;
  logic [Classes-1:0] room_step;

  assign read_next = (SegCountW + 1)'(read_beat) + (SegCountW + 1)'(read_go);

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      lines_now[c] = (SegCountW + 1)'(seg_beats[class_seg[c]]);
      room_keep[c] = (lines_now[c] < read_next);
      room_step[c] = ((lines_now[c] + 1'b1) < read_next);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Classes; c++) begin
      if (allocate && (alloc_class == 2'(c))) begin
        class_behind[c] <= reading && (free_seg == read_seg) && !(read_go && read_last);
        class_room[c]   <= 1'b1;
      end else begin
        if (read_go && read_last) begin
          class_behind[c] <= 1'b0;
        end
        class_room[c] <= (write && write_onehot[c]) ? room_step[c] : room_keep[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_used <= '0;
    end else begin
      for (int s = 0; s < Segments; s++) begin
        if (allocate && (free_seg == SegmentW'(s))) begin
          seg_used[s] <= 1'b1;
        end else if (seg_free[s]) begin
          seg_used[s] <= 1'b0;
        end
      end
    end
  end

  // First line of each segment. The owner's line is copied while the segment
  // is empty instead of on its first write, to keep the late write select off
  // these registers. The owner's line only moves when it writes, so the last
  // copy is the line of the first write. Nothing reads a segment's line
  // before the segment is queued.
  logic [Segments-1:0][LineAddrW-1:0] owner_line;

  always_comb begin
    for (int s = 0; s < Segments; s++) begin
      owner_line[s] = seg_line[s];
      for (int c = 0; c < Classes; c++) begin
        if (has_segment[c] && (class_seg[c] == SegmentW'(s))) begin
          owner_line[s] = class_line[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Segments; s++) begin
      if (seg_beats[s] == '0) begin
        seg_line[s] <= owner_line[s];
      end
    end
  end

  // The write that queues a segment is its last, so the final flag and tail
  // are taken on every write, which keeps the late queue decision off them
  always_ff @(posedge clk) begin
    for (int s = 0; s < Segments; s++) begin
      if (allocate && (free_seg == SegmentW'(s))) begin
        seg_beats[s] <= '0;
        seg_slot[s]  <= job_slot;
        seg_final[s] <= 1'b0;
      end else if (write && (write_seg == SegmentW'(s))) begin
        seg_beats[s] <= seg_beats[s] + 1'b1;
        seg_final[s] <= write_final;
        seg_tail[s]  <= write_class_tail;
      end
    end
  end

  // ===========================================================================
  // Buffer RAM
  // ===========================================================================

  alm_ram_1r1w #(
      .WORDS(Words),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk  (clk),
      .re   (read_go),
      .raddr(read_addr),
      .rdata(read_data),
      .we   (write),
      .waddr({write_seg, seg_beats[write_seg][SegBeatW-1:0]}),
      .wdata(write_data)
  );

endmodule
