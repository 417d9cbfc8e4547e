// =============================================================================
// alm_uci_out.sv : UCI LLR writer to the UCI buffer
// =============================================================================

// The buffer is four segments of SEGMENT_BEATS lines. Each class fills a
// segment of its own, and a segment holds exactly one burst, so the segment
// that no class is filling is the one that keeps the writes moving.
module alm_uci_out
  import alm_pkg::*;
#(
    parameter int SEGMENT_BEATS = BURST_BEATS,
    parameter int OUTSTANDING   = 16
) (
    input logic                 clk,
    input logic                 rst_n,
          alm_slot_if.reader    slots,
          alm_slot_rd_if.reader uci_rd,
          alm_stream_if.sink    uci_in,
          alm_axi_wr_if.master  uci_wr,
          alm_stream_if.source  done_out
);

  // verilog_format: off
  localparam int Classes    = 3;
  localparam int Csi2       = 2;
  localparam int Segments   = 4;
  localparam int SegmentW   = 2;
  localparam int LineBytes  = AXI_DATA_W / 8;
  localparam int LineShift  = $clog2(LineBytes);
  localparam int FillW      = LineShift;
  localparam int LineAddrW  = AXI_ADDR_W - LineShift;
  localparam int PageLineW  = 12 - LineShift;
  localparam int SegBeatW   = $clog2(SEGMENT_BEATS);
  localparam int SegCountW  = $clog2(SEGMENT_BEATS + 1);
  localparam int Words      = Segments * SEGMENT_BEATS;
  localparam int RamAddrW   = SegmentW + SegBeatW;
  localparam int LinesW     = UCI_BYTES_W - LineShift + 1;
  localparam int PendingW   = $clog2(OUTSTANDING + Segments + 1);
  localparam int SpanBytes  = LineBytes + FE_LLRS;
  // verilog_format: on

  typedef enum logic [2:0] {
    JOB_WAIT,
    JOB_READ,
    JOB_SPLIT,
    JOB_PLACE,
    JOB_RUN
  } job_state_e;

  // ===========================================================================
  // Interface mirrors
  // ===========================================================================

  logic                  aw_valid;
  logic                  aw_ready;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [ AXI_LEN_W-1:0] aw_len;
  logic                  w_valid;
  logic                  w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;
  logic                  b_valid;
  logic                  b_ready;
  logic [           1:0] b_resp;

  assign uci_wr.aw_valid = aw_valid;
  assign aw_ready        = uci_wr.aw_ready;
  assign uci_wr.aw_addr  = aw_addr;
  assign uci_wr.aw_len   = aw_len;
  assign uci_wr.w_valid  = w_valid;
  assign w_ready         = uci_wr.w_ready;
  assign uci_wr.w_data   = w_data;
  assign uci_wr.w_strb   = w_strb;
  assign uci_wr.w_last   = w_last;
  assign b_valid         = uci_wr.b_valid;
  assign uci_wr.b_ready  = b_ready;
  assign b_resp          = uci_wr.b_resp;

  // ===========================================================================
  // Per-slot state
  // ===========================================================================

  logic       [  JOB_SLOTS-1:0]               wr_err;
  logic       [   PendingW-1:0]               pending     [JOB_SLOTS];

  // ===========================================================================
  // Job intake
  // ===========================================================================

  job_state_e                                 job_state;
  job_tag_t                                   job_tag;
  logic       [     SLOT_W-1:0]               job_slot;
  logic                                       job_uci;
  logic       [  LineAddrW-1:0]               job_base;
  logic       [UCI_BYTES_W-1:0]               job_bytes   [  Classes];
  logic       [     LinesW-1:0]               csi1_offset;
  logic       [     LinesW-1:0]               csi2_offset;
  logic       [    Classes-1:0]               active;
  logic                                       job_end;

  // Class state
  logic       [  LineAddrW-1:0]               class_line  [  Classes];
  logic       [UCI_BYTES_W-1:0]               class_left  [  Classes];
  logic       [      FillW-1:0]               class_fill  [  Classes];
  logic       [      FillW-1:0]               class_tail  [  Classes];
  logic       [ AXI_DATA_W-1:0]               class_word  [  Classes];
  logic       [    Classes-1:0]               has_segment;
  logic       [    Classes-1:0]               class_open;
  logic       [    Classes-1:0][SegmentW-1:0] class_seg;

  function automatic logic [LinesW-1:0] lines_of(logic [UCI_BYTES_W-1:0] bytes);
    return LinesW'(({1'b0, bytes} + (UCI_BYTES_W + 1)'(LineBytes - 1)) >> LineShift);
  endfunction

  assign job_slot = tag_slot(job_tag);
  assign uci_rd.slot = job_slot;
  assign job_uci      = !uci_rd.fields.reject && uci_rd.fields.uci_en
                        && ((uci_rd.fields.ack_bytes != '0) || (uci_rd.fields.csi1_bytes != '0)
                            || (uci_rd.fields.csi2_bytes != '0));
  assign job_end = (job_state == JOB_READ && !job_uci) || (job_state == JOB_RUN && (active == '0));

  // Only the entry's reject flag, UCI flag, address and class sizes are used
  logic unused_fields;
  assign unused_fields = ^{
    uci_rd.fields.n_re,
    uci_rd.fields.n_re_sch,
    uci_rd.fields.layers_minus_1,
    uci_rd.fields.qm,
    uci_rd.fields.fh,
    uci_rd.fields.n_symb,
    uci_rd.fields.ack_mode,
    uci_rd.fields.ack_kind,
    uci_rd.fields.csi1_kind,
    uci_rd.fields.csi2_kind,
    uci_rd.fields.uci_addr[LineShift-1:0],
    uci_rd.fields.sym_re,
    uci_rd.fields.sym_dmrs,
    uci_rd.fields.hop
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state <= JOB_WAIT;
      job_tag   <= '0;
    end else begin
      case (job_state)
        JOB_WAIT: begin
          if (tag_live(job_tag, slots.ready, slots.lap)) begin
            job_state <= JOB_READ;
          end
        end
        JOB_READ:  job_state <= job_uci ? JOB_SPLIT : JOB_WAIT;
        JOB_SPLIT: job_state <= JOB_PLACE;
        JOB_PLACE: job_state <= JOB_RUN;
        JOB_RUN: begin
          if (active == '0) begin
            job_state <= JOB_WAIT;
          end
        end
        default:   job_state <= JOB_WAIT;
      endcase
      if (job_end) begin
        job_tag <= tag_next(job_tag);
      end
    end
  end

  // Region starts, one line boundary after the class before
  always_ff @(posedge clk) begin
    if (job_state == JOB_READ) begin
      job_base     <= uci_rd.fields.uci_addr[AXI_ADDR_W-1:LineShift];
      job_bytes[0] <= uci_rd.fields.ack_bytes;
      job_bytes[1] <= uci_rd.fields.csi1_bytes;
      job_bytes[2] <= uci_rd.fields.csi2_bytes;
    end
    if (job_state == JOB_SPLIT) begin
      csi1_offset <= lines_of(job_bytes[0]);
      csi2_offset <= lines_of(job_bytes[0]) + lines_of(job_bytes[1]);
    end
  end

  // ===========================================================================
  // Buffer state
  // ===========================================================================

  logic [  Segments-1:0] seg_used;
  logic [ SegCountW-1:0] seg_beats   [Segments];
  logic [ LineAddrW-1:0] seg_line    [Segments];
  logic [    SLOT_W-1:0] seg_slot    [Segments];
  logic [  Segments-1:0] seg_final;
  logic [     FillW-1:0] seg_tail    [Segments];
  logic [  Segments-1:0] seg_drop;
  logic [  Segments-1:0] seg_free;

  // Burst on its way to W
  logic [  SegmentW-1:0] read_seg;
  logic [  SegBeatW-1:0] read_beat;
  logic                  read_go;
  logic                  read_last;
  logic                  reading;

  // A segment is freed once the first line of its burst is read, and the
  // burst's later lines are read while the next class fills it. That class
  // writes only lines that the read has passed.
  assign reading = (read_beat != '0);

  // ===========================================================================
  // Input beats
  // ===========================================================================

  uci_beat_t                 beat;
  logic                      beat_valid;
  logic                      beat_take;
  logic      [Classes-1:0]   in_onehot;
  logic      [Classes-1:0]   beat_onehot;
  logic                      beat_zero;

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
  logic [  FillW:0]   class_sum    [Classes];

  // Every class works out its line decisions from its own registers, and the
  // decoded class only picks the result, to keep the class bits at the end of
  // the fill arithmetic. A class behind the read may write a line the read has
  // passed, but not one that queues the segment.
  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      class_sum[c]     = (FillW + 1)'(class_fill[c]) + (FillW + 1)'(beat.count);
      class_spill[c]   = class_sum[c][FillW];
      class_ending[c]  = (UCI_BYTES_W'(beat.count) >= class_left[c]);
      class_final[c]   = class_ending[c] && (class_sum[c] <= (FillW + 1)'(LineBytes));
      class_closing[c] = (seg_beats[class_seg[c]] == SegCountW'(SEGMENT_BEATS - 1))
                         || (class_line[c][PageLineW-1:0] == '1);
      line_ready[c]    = has_segment[c] && (!class_behind[c] || (class_room[c] && !class_closing[c]));
      last_ready[c]    = has_segment[c] && !class_behind[c];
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
  logic [  LineAddrW-1:0] write_class_line;
  logic [      FillW-1:0] write_class_tail;

  always_comb begin
    beat_fill        = '0;
    beat_left        = '0;
    beat_word_q      = '0;
    flush_word       = '0;
    write_class_seg  = '0;
    write_class_line = '0;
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
        write_class_line = class_line[c];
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
  assign defer      = held_valid && beat_onehot[Csi2];
  assign held_stall = held_valid && (zero_line || (defer && beat_word))
                      && (!held_ready || (beat_zero && beat_word));

  assign beat_take  = beat_valid && (job_state == JOB_RUN) && (class_open != '0) && !flush_pending
                      && !(|(class_stall & beat_onehot)) && !held_stall;
  assign held_load  = beat_take && (zero_line || (defer && beat_word));

  // ===========================================================================
  // Line writes into the buffer
  // ===========================================================================

  logic                  write;
  logic [AXI_DATA_W-1:0] write_data;
  logic                  write_final;
  logic [  SegmentW-1:0] write_seg;
  logic                  write_queue;

  // One line write per cycle: the beat's own line first, then the held line,
  // then the last line of a class whose final beat spilled over. The writing
  // class is chosen without the beat's take, which is late in the cycle, so
  // the held line also gives way to a beat that would write but waits.
  logic beat_wants;

  assign flush_pending = (flush_mask != '0);
  assign flush_onehot  = flush_mask & ~(flush_mask - 1'b1);
  assign beat_wants    = beat_valid && (job_state == JOB_RUN) && beat_word && !defer && !held_stall
                         && !flush_pending;
  assign direct_write  = beat_take && beat_word && !defer;
  assign held_write    = held_valid && held_ready && !beat_wants;
  assign flush_write   = flush_pending && !held_valid && |(last_ready & flush_onehot);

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
      if (job_state == JOB_PLACE) begin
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
    if (job_state == JOB_PLACE) begin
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

  logic                free_any;
  logic [SegmentW-1:0] free_seg;
  logic [ Classes-1:0] want;
  logic                renew;
  logic                allocate;
  logic [         1:0] alloc_class;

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
  assign want  = (job_state == JOB_RUN) ? (active & ~has_segment) : '0;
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
  logic [ SegCountW:0] lines_now  [Classes];
  logic [ SegCountW:0] read_next;
  logic [Classes-1:0]  room_keep;
  logic [Classes-1:0]  room_step;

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

  always_ff @(posedge clk) begin
    for (int s = 0; s < Segments; s++) begin
      if (allocate && (free_seg == SegmentW'(s))) begin
        seg_beats[s] <= '0;
        seg_slot[s]  <= job_slot;
        seg_final[s] <= 1'b0;
      end else if (write && (write_seg == SegmentW'(s))) begin
        seg_beats[s] <= seg_beats[s] + 1'b1;
        if (seg_beats[s] == '0) begin
          seg_line[s] <= write_class_line;
        end
        if (write_queue) begin
          seg_final[s] <= write_final;
          seg_tail[s]  <= write_class_tail;
        end
      end
    end
  end

  // ===========================================================================
  // Buffer RAM
  // ===========================================================================

  logic [  RamAddrW-1:0] read_addr;
  logic [AXI_DATA_W-1:0] read_data;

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

  // ===========================================================================
  // Segment queue in write order
  // ===========================================================================

  // Entries are pushed when queued, passed by the address stage, then by the
  // read stage. Every segment is in the queue at most once, so four entries
  // never overflow.
  logic [Segments-1:0][SegmentW-1:0] order;
  logic [SegmentW:0] push_ptr;
  logic [SegmentW:0] aw_ptr;
  logic [SegmentW:0] read_ptr;

  always_ff @(posedge clk) begin
    if (write_queue) begin
      order[push_ptr[SegmentW-1:0]] <= write_seg;
    end
  end

  // ===========================================================================
  // Address stage
  // ===========================================================================

  logic                aw_waiting;
  logic [SegmentW-1:0] aw_seg;
  logic [  SLOT_W-1:0] aw_slot;
  logic                aw_open;
  logic                aw_drop;
  logic                aw_commit;
  logic                aw_issue;
  logic                pend_room;
  logic                pend_valid;
  logic [  SLOT_W-1:0] b_slot;
  logic                b_fire;
  logic                b_error;

  assign aw_waiting = (aw_ptr != push_ptr);
  assign aw_seg = order[aw_ptr[SegmentW-1:0]];
  assign aw_slot = seg_slot[aw_seg];
  assign aw_open = !aw_valid || aw_ready;

  // An error offered in this cycle stops the job's next burst already. It is
  // taken from BVALID, not the handshake, to keep BREADY out of the loop.
  assign aw_drop    = slots.abort[aw_slot] || wr_err[aw_slot]
                      || (b_valid && resp_error(b_resp) && (b_slot == aw_slot));
  assign aw_commit = aw_waiting && aw_open && (aw_drop || pend_room);
  assign aw_issue = aw_commit && !aw_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      push_ptr <= '0;
      aw_ptr   <= '0;
    end else begin
      if (aw_issue) begin
        aw_valid <= 1'b1;
      end else if (aw_ready) begin
        aw_valid <= 1'b0;
      end
      if (write_queue) begin
        push_ptr <= push_ptr + 1'b1;
      end
      if (aw_commit) begin
        aw_ptr <= aw_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      aw_addr <= {seg_line[aw_seg], LineShift'(0)};
      aw_len  <= AXI_LEN_W'(seg_beats[aw_seg] - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Segments; s++) begin
      if (allocate && (free_seg == SegmentW'(s))) begin
        seg_drop[s] <= 1'b0;
      end else if (aw_commit && (aw_seg == SegmentW'(s))) begin
        seg_drop[s] <= aw_drop;
      end
    end
  end

  // ===========================================================================
  // Read stage and write data
  // ===========================================================================

  // The RAM holds its read word until the next read, so the word on W is
  // read again only when it is taken, and no data register is needed. The
  // burst's length and strobes are kept from its first read, because its
  // segment may be taken by a class before the burst's last line is read.
  logic                  read_waiting;
  logic                  read_drop;
  logic                  w_fire;
  logic                  out_last;
  logic [AXI_STRB_W-1:0] out_strb;
  logic [ SegCountW-1:0] read_length;
  logic                  read_final;
  logic [     FillW-1:0] read_tail;
  logic [ SegCountW-1:0] burst_beats;
  logic                  burst_final;
  logic [     FillW-1:0] burst_tail;

  assign read_waiting = (read_ptr != aw_ptr);
  assign read_seg     = order[read_ptr[SegmentW-1:0]];
  assign read_drop    = read_waiting && seg_drop[read_seg];
  assign read_go      = read_waiting && !seg_drop[read_seg] && (!w_valid || w_fire);
  assign read_addr    = {read_seg, read_beat};
  assign burst_beats  = reading ? read_length : seg_beats[read_seg];
  assign burst_final  = reading ? read_final : seg_final[read_seg];
  assign burst_tail   = reading ? read_tail : seg_tail[read_seg];
  assign read_last    = ((SegCountW'(read_beat) + 1'b1) == burst_beats);
  assign w_fire       = w_valid && w_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid   <= 1'b0;
      read_ptr  <= '0;
      read_beat <= '0;
    end else begin
      if (read_go) begin
        w_valid   <= 1'b1;
        read_beat <= read_last ? '0 : read_beat + 1'b1;
      end else if (w_fire) begin
        w_valid <= 1'b0;
      end
      if ((read_go && read_last) || read_drop) begin
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_go && !reading) begin
      read_length <= seg_beats[read_seg];
      read_final  <= seg_final[read_seg];
      read_tail   <= seg_tail[read_seg];
    end
    if (read_go) begin
      out_last <= read_last;
      if (read_last && burst_final && (burst_tail != '0)) begin
        out_strb <= (AXI_STRB_W'(1) << burst_tail) - 1'b1;
      end else begin
        out_strb <= '1;
      end
    end
  end

  assign w_data = read_data;
  assign w_strb = out_strb;
  assign w_last = out_last;

  always_comb begin
    seg_free = '0;
    if (read_go && !reading) begin
      seg_free[read_seg] = 1'b1;
    end
    if (read_drop) begin
      seg_free[read_seg] = 1'b1;
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic [$clog2(OUTSTANDING+1)-1:0] unused_pend_count;

  alm_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(OUTSTANDING)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_issue),
      .in_ready (pend_room),
      .in_data  (aw_slot),
      .out_valid(pend_valid),
      .out_ready(b_fire),
      .out_data (b_slot),
      .count    (unused_pend_count)
  );

  assign b_ready = pend_valid;
  assign b_fire  = b_valid && b_ready;

  assign b_error = b_fire && resp_error(b_resp);

  // Segments and bursts of each slot's job not yet finished. A segment counts
  // from its allocation until it is dropped or its burst's response returns.
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    logic pend_up;
    logic pend_drop;
    logic pend_resp;

    assign pend_up   = allocate && (job_slot == SLOT_W'(s));
    assign pend_drop = aw_commit && aw_drop && (aw_slot == SLOT_W'(s));
    assign pend_resp = b_fire && (b_slot == SLOT_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_err[s]  <= 1'b0;
        pending[s] <= '0;
      end else begin
        if ((job_state == JOB_READ) && (job_slot == SLOT_W'(s))) begin
          wr_err[s] <= 1'b0;
        end else if (b_error && (b_slot == SLOT_W'(s))) begin
          wr_err[s] <= 1'b1;
        end
        pending[s] <= pending[s] + PendingW'(pend_up) - PendingW'(pend_drop) - PendingW'(pend_resp);
      end
    end
  end

  // ===========================================================================
  // Reports in job order
  // ===========================================================================

  job_tag_t              report_tag;
  logic     [SLOT_W-1:0] report_slot;
  logic                  report;

  // The intake has passed the job once its tag differs
  assign report_slot = tag_slot(report_tag);
  assign report = tag_live(
      report_tag, slots.ready, slots.lap
  ) && (report_tag != job_tag) && (pending[report_slot] == '0) &&
      (!done_out.valid || done_out.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_tag     <= '0;
      done_out.valid <= 1'b0;
    end else begin
      if (report) begin
        report_tag     <= tag_next(report_tag);
        done_out.valid <= 1'b1;
      end else if (done_out.ready) begin
        done_out.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report) begin
      done_out.data.job    <= report_tag;
      done_out.data.wr_err <= wr_err[report_slot];
    end
  end

endmodule
