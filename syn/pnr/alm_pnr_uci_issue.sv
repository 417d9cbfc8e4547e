// =============================================================================
// alm_pnr_uci_issue.sv : UCI burst issue and reports with flat ports
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_uci_issue
  import alm_pkg::*;
#(
    localparam int LineShift = $clog2(AXI_DATA_W / 8),
    localparam int LineAddrW = AXI_ADDR_W - LineShift,
    localparam int SegBeatW  = $clog2(BURST_BEATS),
    localparam int SegCountW = $clog2(BURST_BEATS + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_AXI_WR_MASTER_PORTS(uci_wr),
    `ALM_PNR_STREAM_SOURCE_PORTS(done_out, uci_done_t),
    input  job_tag_t                      job_tag,
    input  logic                          job_read,
    input  logic     [SLOT_W-1:0]         job_slot,
    input  logic                          write_queue,
    input  logic     [1:0]                write_seg,
    input  logic                          allocate,
    input  logic     [1:0]                free_seg,
    input  logic     [3:0][LineAddrW-1:0] seg_line,
    input  logic     [3:0][SegCountW-1:0] seg_beats,
    input  logic     [3:0][SLOT_W-1:0]    seg_slot,
    input  logic     [3:0]                seg_final,
    input  logic     [3:0][LineShift-1:0] seg_tail,
    output logic                          reading,
    output logic                          read_go,
    output logic                          read_last,
    output logic     [1:0]                read_seg,
    output logic     [SegBeatW-1:0]       read_beat,
    output logic     [SegBeatW+1:0]       read_addr,
    output logic     [3:0]                seg_free,
    input  logic     [AXI_DATA_W-1:0]     read_data
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_AXI_WR_MASTER_WIRES(uci_wr)
  `ALM_PNR_STREAM_SOURCE_WIRES(done_out, uci_done_t)

  alm_uci_issue u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .slots      (slots),
      .uci_wr     (uci_wr),
      .done_out   (done_out),
      .job_tag    (job_tag),
      .job_read   (job_read),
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
