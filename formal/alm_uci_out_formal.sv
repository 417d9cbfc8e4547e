// =============================================================================
// alm_uci_out_formal.sv : proof harness for UCI writer progress
// =============================================================================

// Sizes: four segments of SEGMENT_BEATS lines (two by default, a buffer of
// eight lines), two bursts awaiting responses, and beats for the first
// FORMAL_JOBS jobs, each with class regions of up to 255 bytes anywhere in
// one 4 KB page. The other slots' jobs pass without beats. With
// FORMAL_INVARIANTS the harness checks the buffer properties for any memory
// timing, and otherwise the progress bounds under the timing stated below.
`ifndef FORMAL_SEGMENT_BEATS
`define FORMAL_SEGMENT_BEATS 2
`endif

`ifndef FORMAL_JOBS
`define FORMAL_JOBS 2
`endif

`ifndef FORMAL_INPUT_BOUND
`define FORMAL_INPUT_BOUND 16
`endif

module alm_uci_out_formal
  import alm_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic [                     1:0] in_cls,
    input logic                            in_punct,
    input logic [            FE_CNT_W-1:0] in_count,
    input logic [FE_LLRS-1:0][LLR_W-1:0]   in_llr,
    input logic                            aw_ready,
    input logic                            w_ready,
    input logic                            b_valid,
    input logic [                     1:0] b_resp,
    input logic                            done_ready,
    input logic [           JOB_SLOTS-1:0] abort,
    // job entries, held for the whole run
    input logic [JOB_SLOTS-1:0][       7:0] ack_bytes,
    input logic [JOB_SLOTS-1:0][       7:0] csi1_bytes,
    input logic [JOB_SLOTS-1:0][       7:0] csi2_bytes,
    input logic [JOB_SLOTS-1:0][       6:0] first_line,
    input logic [           JOB_SLOTS-1:0] reject,
    input logic [           JOB_SLOTS-1:0] uci_en
);

  localparam int SegmentBeats = `FORMAL_SEGMENT_BEATS;
  localparam int Outstanding = 2;

  // AWREADY and WREADY follow a valid within ReadyWait stalled cycles, and
  // while a burst has its WLAST taken and no response, one arrives within
  // ResponseWait cycles. The input then waits fewer than InputBound cycles.
  localparam int ReadyWait = 2;
  localparam int ResponseWait = 4;
  localparam int InputBound = `FORMAL_INPUT_BOUND;
  localparam int OwnWaitBound = 4 * (SegmentBeats + 3) + 8;
  localparam int WaitW = 8;

  alm_slot_if slots ();
  alm_slot_rd_if #(.T(uci_param_t)) uci_rd ();
  alm_stream_if #(.T(uci_beat_t)) uci_in (.clk(clk), .rst_n(rst_n));
  alm_stream_if #(.T(uci_done_t)) done_out (.clk(clk), .rst_n(rst_n));
  alm_axi_wr_if uci_wr ();

  // Tags 0 to 7 are live, so the harness stops offering beats at tag 8
  assign slots.ready   = '1;
  assign slots.lap     = '0;
  assign slots.abort   = abort;
  assign slots.wb_done = '0;

  always_comb begin
    uci_rd.fields            = '0;
    uci_rd.fields.reject     = reject[uci_rd.slot];
    uci_rd.fields.uci_en     = uci_en[uci_rd.slot];
    uci_rd.fields.uci_addr   = {28'h0001000, first_line[uci_rd.slot], 5'd0};
    uci_rd.fields.ack_bytes  = UCI_BYTES_W'(ack_bytes[uci_rd.slot]);
    uci_rd.fields.csi1_bytes = UCI_BYTES_W'(csi1_bytes[uci_rd.slot]);
    uci_rd.fields.csi2_bytes = UCI_BYTES_W'(csi2_bytes[uci_rd.slot]);
  end

  assign uci_in.valid      = in_valid;
  assign uci_in.data.cls   = uci_class_t'(in_cls);
  assign uci_in.data.punct = in_punct;
  assign uci_in.data.count = in_count;
  assign uci_in.data.llr   = in_llr;
  assign uci_wr.aw_ready   = aw_ready;
  assign uci_wr.w_ready    = w_ready;
  assign uci_wr.b_valid    = b_valid;
  assign uci_wr.b_resp     = b_resp;
  assign done_out.ready    = done_ready;

  alm_uci_out #(
      .SEGMENT_BEATS(SegmentBeats),
      .OUTSTANDING  (Outstanding)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slots   (slots),
      .uci_rd  (uci_rd),
      .uci_in  (uci_in),
      .uci_wr  (uci_wr),
      .done_out(done_out)
  );

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Beats of each job in job order, within its class sizes
  // ---------------------------------------------------------------------------

  job_tag_t         stream_tag;
  logic [2:0][7:0]  stream_left;
  logic             stream_load;
  logic             in_fire;
  logic     [ 1:0]  in_class;

  assign uci_in.data.job = stream_tag;
  assign in_fire         = in_valid && uci_in.ready;
  assign in_class        = in_cls - 2'd1;
  assign stream_load     = (stream_left[0] == '0) && (stream_left[1] == '0)
                           && (stream_left[2] == '0);

  // The first job's sizes are loaded in reset; a finished job's in the cycle
  // after its last beat
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_tag <= '0;
      started    <= 1'b0;
    end else if (!started || stream_load) begin
      started <= 1'b1;
      if (started) begin
        stream_tag <= tag_next(stream_tag);
      end
    end
  end

  logic [2:0] load_slot;
  assign load_slot = started ? tag_slot(tag_next(stream_tag)) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !started || stream_load) begin
      stream_left[0] <= (!reject[load_slot] && uci_en[load_slot]) ? ack_bytes[load_slot] : '0;
      stream_left[1] <= (!reject[load_slot] && uci_en[load_slot]) ? csi1_bytes[load_slot] : '0;
      stream_left[2] <= (!reject[load_slot] && uci_en[load_slot]) ? csi2_bytes[load_slot] : '0;
    end else if (in_fire && in_punct) begin
      stream_left[0] <= stream_left[0] - 8'(in_count);
      stream_left[2] <= stream_left[2] - 8'(in_count);
    end else if (in_fire) begin
      stream_left[in_class] <= stream_left[in_class] - 8'(in_count);
    end
  end

  // A beat offered and not taken stays, unchanged
  logic                            held;
  logic                            held_punct;
  logic [                     1:0] held_cls;
  logic [            FE_CNT_W-1:0] held_count;
  logic [FE_LLRS-1:0][LLR_W-1:0]   held_llr;

  always_ff @(posedge clk) begin
    held       <= rst_n && in_valid && !uci_in.ready;
    held_cls   <= in_cls;
    held_punct <= in_punct;
    held_count <= in_count;
    held_llr   <= in_llr;
  end

  m_in_job      : assume property (@(posedge clk) !in_valid
                                   || (rst_n && started && !stream_load
                                       && stream_tag < SEQ_W'(`FORMAL_JOBS)));
  m_in_class    : assume property (@(posedge clk) !in_valid || (in_cls != 2'd0
                                   && stream_left[in_class] != '0));
  m_in_count    : assume property (@(posedge clk) !in_valid || (in_count != '0
                                   && in_count <= FE_CNT_W'(FE_LLRS)
                                   && 8'(in_count) <= stream_left[in_class]));
  // A punctured beat is CSI part 2 and takes as many HARQ-ACK LLRs
  m_in_punct    : assume property (@(posedge clk) !in_valid || !in_punct || (in_cls == 2'd3
                                   && 8'(in_count) <= stream_left[0]));
  // The LLR values take no part in progress, so they are held at zero
  m_in_zero     : assume property (@(posedge clk) in_llr == '0);
  m_in_hold     : assume property (@(posedge clk) !held
                                   || (in_valid && in_cls == held_cls && in_punct == held_punct
                                       && in_count == held_count && in_llr == held_llr));
  logic [JOB_SLOTS-1:0] abort_before;

  always_ff @(posedge clk) abort_before <= first ? '0 : abort;

  // Job entries never change
  logic [JOB_SLOTS*38-1:0] entries;
  logic [JOB_SLOTS*38-1:0] entries_before;

  assign entries = {ack_bytes, csi1_bytes, csi2_bytes, first_line, reject, uci_en};

  always_ff @(posedge clk) entries_before <= entries;

  m_entries     : assume property (@(posedge clk) first || entries == entries_before);
  m_abort_held  : assume property (@(posedge clk) (abort & abort_before) == abort_before);

  // ---------------------------------------------------------------------------
  // Memory side: ready within ReadyWait stalls, responses after WLAST
  // ---------------------------------------------------------------------------

  logic [WaitW-1:0] aw_stall;
  logic [WaitW-1:0] w_stall;
  logic [WaitW-1:0] b_wait;
  logic [       3:0] owed;
  logic              b_fire;
  logic              w_done;

  assign b_fire = b_valid && uci_wr.b_ready;
  assign w_done = uci_wr.w_valid && w_ready && uci_wr.w_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_stall <= '0;
      w_stall  <= '0;
      b_wait   <= '0;
      owed     <= '0;
    end else begin
      aw_stall <= (uci_wr.aw_valid && !aw_ready) ? aw_stall + 1'b1 : '0;
      w_stall  <= (uci_wr.w_valid && !w_ready) ? w_stall + 1'b1 : '0;
      b_wait   <= ((owed != '0) && !b_fire) ? b_wait + 1'b1 : '0;
      owed     <= owed + 4'(w_done) - 4'(b_fire);
    end
  end

  m_b_after_w   : assume property (@(posedge clk) !b_valid || (owed != '0));

  // Response times hold for the progress bound only; the buffer properties
  // are proven for any memory
`ifndef FORMAL_INVARIANTS
  m_aw_ready    : assume property (@(posedge clk) !uci_wr.aw_valid || aw_ready
                                   || aw_stall < WaitW'(ReadyWait));
  m_w_ready     : assume property (@(posedge clk) !uci_wr.w_valid || w_ready
                                   || w_stall < WaitW'(ReadyWait));
  m_b_timely    : assume property (@(posedge clk) (owed == '0) || b_valid
                                   || b_wait < WaitW'(ResponseWait));
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [WaitW-1:0] blocked;
  logic [WaitW-1:0] own_wait;
  logic             axi_wait;

  assign axi_wait = (uci_wr.aw_valid && !aw_ready) || (uci_wr.w_valid && !w_ready)
                    || (!dut.u_issue.pend_room && !b_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || !in_valid || uci_in.ready) begin
      blocked  <= '0;
      own_wait <= '0;
    end else begin
      if (blocked != '1) begin
        blocked <= blocked + 1'b1;
      end
      if (!axi_wait && (own_wait != '1)) begin
        own_wait <= own_wait + 1'b1;
      end
    end
  end

`ifndef FORMAL_INVARIANTS
  // With the memory side as assumed, the input is never blocked for long
  a_input_bound : assert property (@(posedge clk) !rst_n || blocked < WaitW'(InputBound));

  // Whatever the memory does, the unit's own share of a block is bounded
  a_own_wait    : assert property (@(posedge clk) !rst_n || own_wait <= WaitW'(OwnWaitBound));

`else

  // ---------------------------------------------------------------------------
  // Segment accounting, which makes the full-buffer property inductive
  // ---------------------------------------------------------------------------

  // A used segment is filled by exactly one class, or waits in the queue
  // (between the read and push pointers) for its first read. The segment
  // whose burst is being read is free and may be filled again, but only up to
  // the line the read has reached.
  logic [3:0] filling;
  logic [3:0] queued;
  logic [3:0] read_now;
  logic [3:0] waiting;
  logic [2:0] queue_length;
  logic [2:0] issue_length;
  logic [2:0][1:0] class_seg;
  logic [1:0]      offset;
  logic [7:0]      read_seg_lines;
  logic [7:0]      write_seg_lines;

  assign queue_length = dut.u_issue.push_ptr - dut.u_issue.read_ptr;
  assign issue_length = dut.u_issue.aw_ptr - dut.u_issue.read_ptr;

  always_comb begin
    class_seg = dut.u_segments.class_seg;
    for (int s = 0; s < 4; s++) begin
      filling[s] = 1'b0;
      queued[s]  = 1'b0;
      for (int c = 0; c < 3; c++) begin
        if (dut.u_segments.has_segment[c] && (dut.u_segments.class_seg[c] == 2'(s))) begin
          filling[s] = 1'b1;
        end
      end
      for (int i = 0; i < 4; i++) begin
        offset = 2'(i) - dut.u_issue.read_ptr[1:0];
        if ((3'(offset) < queue_length) && (dut.u_issue.order[i] == 2'(s))) begin
          queued[s] = 1'b1;
        end
      end
      read_now[s] = dut.u_issue.reading && (dut.u_issue.read_seg == 2'(s));
    end
    read_seg_lines  = '0;
    write_seg_lines = '0;
    for (int s = 0; s < 4; s++) begin
      if (dut.u_issue.read_seg == 2'(s)) begin
        read_seg_lines = 8'(dut.u_segments.seg_beats[s]);
      end
      if (dut.u_segments.write_seg == 2'(s)) begin
        write_seg_lines = 8'(dut.u_segments.seg_beats[s]);
      end
    end
    waiting = queued & ~read_now;
  end

  a_queue_length : assert property (@(posedge clk) !rst_n
                                    || (queue_length <= 3'd4 && issue_length <= queue_length));
  a_used         : assert property (@(posedge clk) !rst_n
                                    || dut.u_segments.seg_used == (filling | waiting));
  a_alone        : assert property (@(posedge clk) !rst_n || ((filling & waiting) == '0));
  a_classes      : assert property (@(posedge clk) !rst_n
                                    || (!(dut.u_segments.has_segment[0]
                                          && dut.u_segments.has_segment[1]
                                          && class_seg[0] == class_seg[1])
                                        && !(dut.u_segments.has_segment[0]
                                             && dut.u_segments.has_segment[2]
                                             && class_seg[0] == class_seg[2])
                                        && !(dut.u_segments.has_segment[1]
                                             && dut.u_segments.has_segment[2]
                                             && class_seg[1] == class_seg[2])));
  a_entries      : assert property (@(posedge clk) !rst_n
                                    || ($countones(queued) == 32'(queue_length)));

  // A burst being read was issued, and the class filling its segment again
  // stays behind the read
  a_reading      : assert property (@(posedge clk) !rst_n || !dut.u_issue.reading
                                    || ((issue_length != '0)
                                        && (8'(dut.u_issue.read_beat)
                                            < 8'(dut.u_issue.read_length))
                                        && (8'(dut.u_issue.read_length) <= 8'(SegmentBeats))));
  // A withdrawn burst read to its end without W is behind any held request,
  // and a held request that has not been read keeps its queue entry
  logic [1:0] held_index;

  assign held_index = dut.u_issue.aw_ptr[1:0] - 2'd1;

  a_skip         : assert property (@(posedge clk) !rst_n || !dut.u_issue.read_skip
                                    || (dut.u_issue.reading && (issue_length != '0)
                                        && !(dut.u_issue.aw_valid && (issue_length == 3'd1))));
  a_held_entry   : assert property (@(posedge clk) !rst_n || !dut.u_issue.aw_valid
                                    || (issue_length == '0)
                                    || ((dut.u_issue.held_seg == dut.u_issue.order[held_index])
                                        && ((issue_length == 3'd1 && dut.u_issue.reading)
                                            || !dut.u_issue.seg_drop[dut.u_issue.held_seg])));
  a_behind       : assert property (@(posedge clk) !rst_n || !dut.u_issue.reading
                                    || !(filling[dut.u_issue.read_seg])
                                    || (read_seg_lines <= 8'(dut.u_issue.read_beat)));
  // The registered behind and room flags of a class with a segment match the read
  logic [2:0] behind_ok;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      behind_ok[c] = !dut.u_segments.has_segment[c]
                     || ((dut.u_segments.class_behind[c] == read_now[class_seg[c]])
                         && (!dut.u_segments.class_behind[c] || !dut.u_segments.class_room[c]
                             || (read_seg_lines < 8'(dut.u_issue.read_beat))));
    end
  end

  a_behind_flags : assert property (@(posedge clk) !rst_n || (&behind_ok));
  a_write_behind : assert property (@(posedge clk) !rst_n || !dut.u_segments.write
                                    || !dut.u_issue.reading
                                    || (dut.u_segments.write_seg != dut.u_issue.read_seg)
                                    || ((write_seg_lines < 8'(dut.u_issue.read_beat))
                                        && !dut.u_segments.write_queue));

  // A segment being filled has room for a line, and a queued one holds one
  // line or more
  logic [3:0] lines_ok;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      lines_ok[s] = (!filling[s] || (32'(dut.u_segments.seg_beats[s]) < SegmentBeats))
                    && (!waiting[s] || ((32'(dut.u_segments.seg_beats[s]) <= SegmentBeats)
                                        && (dut.u_segments.seg_beats[s] != '0)));
    end
  end

  a_seg_lines    : assert property (@(posedge clk) !rst_n || (&lines_ok));

  // Pending last lines and the held line belong to classes still active
  a_flush_active : assert property (@(posedge clk) !rst_n
                                    || (((dut.u_segments.flush_mask
                                          & (~dut.u_segments.active | dut.u_segments.class_open))
                                         == '0)
                                        && ((dut.u_segments.class_open & ~dut.u_segments.active)
                                            == '0)));
  a_held_active  : assert property (@(posedge clk) !rst_n || !dut.u_segments.held_valid
                                    || (dut.u_segments.active[2]
                                        && (!dut.u_segments.held_final
                                            || (!dut.u_segments.class_open[2]
                                                && !dut.u_segments.flush_mask[2]))));
  a_pending_run  : assert property (@(posedge clk) !rst_n
                                    || (((dut.u_segments.flush_mask == '0)
                                         && !dut.u_segments.held_valid)
                                        || (dut.job_state == 3'd4)));

  // The class decoded ahead of the input skid matches the class it carries
  localparam int BeatW = $bits(uci_beat_t);

  function automatic logic [3:0] decoded(uci_beat_t data);
    if (data.punct) begin
      return 4'b1001;
    end
    return {1'b0, (data.cls == UCI_CLASS_SCH) ? 3'b000 : 3'(1) << (2'(data.cls) - 2'd1)};
  endfunction

  uci_beat_t skid_beat;
  assign skid_beat = dut.u_segments.u_in_skid.skid_data[BeatW-1:0];

  a_decoded     : assert property (@(posedge clk) !rst_n
                                   || ((!dut.u_segments.beat_valid
                                        || ({dut.u_segments.beat_zero, dut.u_segments.beat_onehot}
                                            == decoded(dut.u_segments.beat)))
                                       && (!dut.u_segments.u_in_skid.skid_valid
                                           || (dut.u_segments.u_in_skid.skid_data[BeatW+:4]
                                               == decoded(skid_beat)))));

  // At most three segments fill at once, so a full buffer always holds a
  // segment on its way to W
  a_full_queued : assert property (@(posedge clk) !rst_n || !(&dut.u_segments.seg_used)
                                   || dut.u_issue.aw_waiting || dut.u_issue.read_waiting
                                   || uci_wr.w_valid);

  // A full buffer with a queued segment commits it when the channel is free
  a_full_aw     : assert property (@(posedge clk) !rst_n
                                   || !((&dut.u_segments.seg_used) && dut.u_issue.aw_waiting
                                        && dut.u_issue.aw_open && dut.u_issue.pend_room)
                                   || dut.u_issue.aw_commit);

  // A segment with lines keeps the line of its first write as its burst address
  localparam int LineAddrW = AXI_ADDR_W - $clog2(AXI_DATA_W / 8);

  logic [3:0][LineAddrW-1:0] seg_first_line;
  logic      [LineAddrW-1:0] writer_line;
  logic [3:0]                first_line_ok;

  always_comb begin
    writer_line = '0;
    for (int c = 0; c < 3; c++) begin
      if (dut.u_segments.write_onehot[c]) begin
        writer_line = dut.u_segments.class_line[c];
      end
    end
    for (int s = 0; s < 4; s++) begin
      first_line_ok[s] = !(filling[s] || queued[s]) || (dut.u_segments.seg_beats[s] == '0)
                         || (dut.u_segments.seg_line[s] == seg_first_line[s]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 4; s++) begin
      if (dut.u_segments.write && (dut.u_segments.write_seg == 2'(s))
          && (dut.u_segments.seg_beats[s] == '0)) begin
        seg_first_line[s] <= writer_line;
      end
    end
  end

  a_first_line  : assert property (@(posedge clk) !rst_n || (&first_line_ok));
`endif

endmodule
