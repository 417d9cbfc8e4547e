// =============================================================================
// alm_uci_issue.sv : UCI burst issue, responses and job reports
// =============================================================================

module alm_uci_issue
  import alm_pkg::*;
#(
    parameter  int SEGMENT_BEATS = BURST_BEATS,
    parameter  int OUTSTANDING   = 16,
    localparam int Segments      = 4,
    localparam int SegmentW      = 2,
    localparam int LineShift     = $clog2(AXI_DATA_W / 8),
    localparam int FillW         = LineShift,
    localparam int LineAddrW     = AXI_ADDR_W - LineShift,
    localparam int SegBeatW      = $clog2(SEGMENT_BEATS),
    localparam int SegCountW     = $clog2(SEGMENT_BEATS + 1),
    localparam int RamAddrW      = SegmentW + SegBeatW
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
           alm_slot_if.reader                                   slots,
           alm_axi_wr_if.master                                 uci_wr,
           alm_stream_if.source                                 done_out,
    // job intake
    input  job_tag_t                                            job_tag,
    input  logic                                                job_read,
    input  logic                [    SLOT_W-1:0]                job_slot,
    // queued segments
    input  logic                                                write_queue,
    input  logic                [  SegmentW-1:0]                write_seg,
    input  logic                                                allocate,
    input  logic                [  SegmentW-1:0]                free_seg,
    input  logic                [  Segments-1:0][LineAddrW-1:0] seg_line,
    input  logic                [  Segments-1:0][SegCountW-1:0] seg_beats,
    input  logic                [  Segments-1:0][   SLOT_W-1:0] seg_slot,
    input  logic                [  Segments-1:0]                seg_final,
    input  logic                [  Segments-1:0][    FillW-1:0] seg_tail,
    // burst reads
    output logic                                                reading,
    output logic                                                read_go,
    output logic                                                read_last,
    output logic                [  SegmentW-1:0]                read_seg,
    output logic                [  SegBeatW-1:0]                read_beat,
    output logic                [  RamAddrW-1:0]                read_addr,
    output logic                [  Segments-1:0]                seg_free,
    input  logic                [AXI_DATA_W-1:0]                read_data
);

  localparam int PendingW = $clog2(OUTSTANDING + Segments + 1);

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
  // Per-slot and segment state
  // ===========================================================================

  logic [JOB_SLOTS-1:0] wr_err;
  logic [ PendingW-1:0] pending  [JOB_SLOTS];
  logic [JOB_SLOTS-1:0] allocated;
  logic [ Segments-1:0] seg_drop;

  // A segment is freed once the first line of its burst is read, and the
  // burst's later lines are read while the next class fills it. That class
  // writes only lines that the read has passed.
  assign reading = (read_beat != '0);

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
  logic [SegmentW-1:0] held_seg;
  logic [  SLOT_W-1:0] held_slot;
  logic                held_stop;
  logic                withdraw;
  logic                held_read;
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
  assign aw_drop = slots.abort[aw_slot] || wr_err[aw_slot] || (b_valid && resp_error(
      b_resp
  ) && (b_slot == aw_slot));
  assign aw_commit = aw_waiting && aw_open && (aw_drop || pend_room);
  assign aw_issue = aw_commit && !aw_drop;

  // A request that waits for its grant is judged against the stop in every
  // cycle and withdrawn, because the sharing can hold it for many W bursts
  assign held_stop = slots.abort[held_slot] || wr_err[held_slot] || (b_valid && resp_error(
      b_resp
  ) && (b_slot == held_slot));
  assign withdraw = aw_valid && !aw_ready && held_stop;

  // The held burst has had its first line read, or all of it
  assign held_read = (read_ptr == aw_ptr) || ((read_ptr + 1'b1 == aw_ptr) && (reading || read_go));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      push_ptr <= '0;
      aw_ptr   <= '0;
    end else begin
      if (aw_issue) begin
        aw_valid <= 1'b1;
      end else if (aw_ready || withdraw) begin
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
      aw_addr   <= {seg_line[aw_seg], LineShift'(0)};
      aw_len    <= AXI_LEN_W'(seg_beats[aw_seg] - 1'b1);
      held_seg  <= aw_seg;
      held_slot <= aw_slot;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Segments; s++) begin
      if (allocate && (free_seg == SegmentW'(s))) begin
        seg_drop[s] <= 1'b0;
      end else if (aw_commit && (aw_seg == SegmentW'(s))) begin
        seg_drop[s] <= aw_drop;
      end else if (withdraw && !held_read && (held_seg == SegmentW'(s))) begin
        seg_drop[s] <= 1'b1;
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
  logic                  read_skip;
  logic                  read_open;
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
  assign read_open    = !seg_drop[read_seg] && (!w_valid || w_fire);
  assign read_go      = read_waiting && (read_skip || read_open);
  assign read_addr    = {read_seg, read_beat};
  assign burst_beats  = reading ? read_length : seg_beats[read_seg];
  assign burst_final  = reading ? read_final : seg_final[read_seg];
  assign burst_tail   = reading ? read_tail : seg_tail[read_seg];
  assign read_last    = ((SegCountW'(read_beat) + 1'b1) == burst_beats);
  assign w_fire       = w_valid && w_ready;

  // A withdrawn burst whose read has begun is read to its end without W, so
  // a class that took its segment sees the read pass every line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid   <= 1'b0;
      read_skip <= 1'b0;
      read_ptr  <= '0;
      read_beat <= '0;
    end else begin
      if (withdraw && held_read) begin
        w_valid <= 1'b0;
      end else if (read_go && !read_skip) begin
        w_valid <= 1'b1;
      end else if (w_fire) begin
        w_valid <= 1'b0;
      end
      if (withdraw && held_read && (read_ptr != aw_ptr) && !(read_go && read_last)) begin
        read_skip <= 1'b1;
      end else if (read_go && read_last) begin
        read_skip <= 1'b0;
      end
      if (read_go) begin
        read_beat <= read_last ? '0 : read_beat + 1'b1;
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

  localparam int PendCountW = $clog2(OUTSTANDING + 1);

  logic [PendCountW-1:0] pend_count;
  logic                  unused_pend_ready;

  // A burst enters the queue at its grant, so the held request takes a place
  assign pend_room = ((pend_count + PendCountW'(aw_valid)) < PendCountW'(OUTSTANDING));

  alm_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(OUTSTANDING)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_valid && aw_ready),
      .in_ready (unused_pend_ready),
      .in_data  (held_slot),
      .out_valid(pend_valid),
      .out_ready(b_fire),
      .out_data (b_slot),
      .count    (pend_count)
  );

  assign b_ready = pend_valid;
  assign b_fire  = b_valid && b_ready;

  assign b_error = b_fire && resp_error(b_resp);

  // Segments and bursts of each slot's job not yet finished. A segment counts
  // from its allocation until it is dropped or its burst's response returns.
  // The allocation, which settles late in the cycle, enters the count one
  // cycle later through its own flag, and the report reads both.
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    logic drop_commit;
    logic drop_held;
    logic pend_drop;
    logic pend_resp;

    assign drop_commit = aw_commit && aw_drop && (aw_slot == SLOT_W'(s));
    assign drop_held   = withdraw && (held_slot == SLOT_W'(s));
    assign pend_drop   = drop_commit || drop_held;
    assign pend_resp   = b_fire && (b_slot == SLOT_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_err[s]    <= 1'b0;
        pending[s]   <= '0;
        allocated[s] <= 1'b0;
      end else begin
        allocated[s] <= allocate && (job_slot == SLOT_W'(s));
        if (job_read && (job_slot == SLOT_W'(s))) begin
          wr_err[s] <= 1'b0;
        end else if (b_error && (b_slot == SLOT_W'(s))) begin
          wr_err[s] <= 1'b1;
        end
        pending[s] <= pending[s] + PendingW'(allocated[s]) - PendingW'(pend_drop)
            - PendingW'(pend_resp);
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
  ) && (report_tag != job_tag) && (pending[report_slot] == '0) && !allocated[report_slot] &&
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
