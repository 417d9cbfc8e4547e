// =============================================================================
// alm_uci_out.sv : UCI LLR writer to the UCI buffer
// =============================================================================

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
  localparam int Segments   = 4;
  localparam int SegmentW   = 2;
  localparam int LineBytes  = AXI_DATA_W / 8;
  localparam int LineShift  = $clog2(LineBytes);
  localparam int FillW      = LineShift;
  localparam int LineAddrW  = AXI_ADDR_W - LineShift;
  localparam int SegBeatW   = $clog2(SEGMENT_BEATS);
  localparam int SegCountW  = $clog2(SEGMENT_BEATS + 1);
  localparam int RamAddrW   = SegmentW + SegBeatW;
  localparam int LinesW     = UCI_BYTES_W - LineShift + 1;
  // verilog_format: on

  typedef enum logic [2:0] {
    JOB_WAIT,
    JOB_READ,
    JOB_SPLIT,
    JOB_PLACE,
    JOB_RUN
  } job_state_e;

  // ===========================================================================
  // Job intake
  // ===========================================================================

  job_state_e                                  job_state;
  job_tag_t                                    job_tag;
  logic       [   SLOT_W-1:0]                  job_slot;
  logic                                        job_uci;
  logic       [LineAddrW-1:0]                  job_base;
  logic       [  Classes-1:0][UCI_BYTES_W-1:0] job_bytes;
  logic       [   LinesW-1:0]                  csi1_offset;
  logic       [   LinesW-1:0]                  csi2_offset;
  logic       [  Classes-1:0]                  active;
  logic                                        job_end;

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
  // Class lines and segments
  // ===========================================================================

  logic                                 write_queue;
  logic [  SegmentW-1:0]                write_seg;
  logic                                 allocate;
  logic [  SegmentW-1:0]                free_seg;
  logic [  Segments-1:0][LineAddrW-1:0] seg_line;
  logic [  Segments-1:0][SegCountW-1:0] seg_beats;
  logic [  Segments-1:0][   SLOT_W-1:0] seg_slot;
  logic [  Segments-1:0]                seg_final;
  logic [  Segments-1:0][    FillW-1:0] seg_tail;
  logic                                 reading;
  logic                                 read_go;
  logic                                 read_last;
  logic [  SegmentW-1:0]                read_seg;
  logic [  SegBeatW-1:0]                read_beat;
  logic [  RamAddrW-1:0]                read_addr;
  logic [  Segments-1:0]                seg_free;
  logic [AXI_DATA_W-1:0]                read_data;

  alm_uci_segments #(
      .SEGMENT_BEATS(SEGMENT_BEATS)
  ) u_segments (
      .clk        (clk),
      .rst_n      (rst_n),
      .uci_in     (uci_in),
      .job_run    (job_state == JOB_RUN),
      .job_place  (job_state == JOB_PLACE),
      .job_slot   (job_slot),
      .job_base   (job_base),
      .job_bytes  (job_bytes),
      .csi1_offset(csi1_offset),
      .csi2_offset(csi2_offset),
      .active     (active),
      .write_queue(write_queue),
      .write_seg  (write_seg),
      .allocate   (allocate),
      .free_seg   (free_seg),
      .seg_line   (seg_line),
      .seg_beats  (seg_beats),
      .seg_slot   (seg_slot),
      .seg_final  (seg_final),
      .seg_tail   (seg_tail),
      .reading    (reading),
      .read_go    (read_go),
      .read_last  (read_last),
      .read_seg   (read_seg),
      .read_beat  (read_beat),
      .read_addr  (read_addr),
      .seg_free   (seg_free),
      .read_data  (read_data)
  );

  // ===========================================================================
  // Bursts, responses and reports
  // ===========================================================================

  alm_uci_issue #(
      .SEGMENT_BEATS(SEGMENT_BEATS),
      .OUTSTANDING  (OUTSTANDING)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .slots      (slots),
      .uci_wr     (uci_wr),
      .done_out   (done_out),
      .job_tag    (job_tag),
      .job_read   (job_state == JOB_READ),
      .job_slot   (job_slot),
      .write_queue(write_queue),
      .write_seg  (write_seg),
      .allocate   (allocate),
      .free_seg   (free_seg),
      .seg_line   (seg_line),
      .seg_beats  (seg_beats),
      .seg_slot   (seg_slot),
      .seg_final  (seg_final),
      .seg_tail   (seg_tail),
      .reading    (reading),
      .read_go    (read_go),
      .read_last  (read_last),
      .read_seg   (read_seg),
      .read_beat  (read_beat),
      .read_addr  (read_addr),
      .seg_free   (seg_free),
      .read_data  (read_data)
  );

endmodule
