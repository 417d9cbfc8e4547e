// =============================================================================
// alm_pnr_uci_segments.sv : UCI class lines and segments with flat ports
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_uci_segments
  import alm_pkg::*;
#(
    localparam int LineShift = $clog2(AXI_DATA_W / 8),
    localparam int LineAddrW = AXI_ADDR_W - LineShift,
    localparam int LinesW    = UCI_BYTES_W - LineShift + 1,
    localparam int SegBeatW  = $clog2(BURST_BEATS),
    localparam int SegCountW = $clog2(BURST_BEATS + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    `ALM_PNR_STREAM_SINK_PORTS(uci_in, uci_beat_t),
    input  logic                        job_run,
    input  logic                        job_place,
    input  logic [SLOT_W-1:0]           job_slot,
    input  logic [LineAddrW-1:0]        job_base,
    input  logic [2:0][UCI_BYTES_W-1:0] job_bytes,
    input  logic [LinesW-1:0]           csi1_offset,
    input  logic [LinesW-1:0]           csi2_offset,
    output logic [2:0]                  active,
    output logic                        write_queue,
    output logic [1:0]                  write_seg,
    output logic                        allocate,
    output logic [1:0]                  free_seg,
    output logic [3:0][LineAddrW-1:0]   seg_line,
    output logic [3:0][SegCountW-1:0]   seg_beats,
    output logic [3:0][SLOT_W-1:0]      seg_slot,
    output logic [3:0]                  seg_final,
    output logic [3:0][LineShift-1:0]   seg_tail,
    input  logic                        reading,
    input  logic                        read_go,
    input  logic                        read_last,
    input  logic [1:0]                  read_seg,
    input  logic [SegBeatW-1:0]         read_beat,
    input  logic [SegBeatW+1:0]         read_addr,
    input  logic [3:0]                  seg_free,
    output logic [AXI_DATA_W-1:0]       read_data
);

  `ALM_PNR_STREAM_SINK_WIRES(uci_in, uci_beat_t)

  alm_uci_segments u_segments (
      .clk        (clk),
      .rst_n      (rst_n),
      .uci_in     (uci_in),
      .job_run    (job_run),
      .job_place  (job_place),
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

endmodule
