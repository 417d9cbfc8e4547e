// =============================================================================
// alm_pnr_layer_demap.sv : layer demapper with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_layer_demap
  import alm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [AXIS_USER_W-1:0] s_axis_tuser,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(slot_rd, layer_demap_slot_t),
    `ALM_PNR_FLAG_SOURCE_PORTS(flag),
    `ALM_PNR_PACKET_DONE_SOURCE_PORTS(packet_done),
    `ALM_PNR_STREAM_SOURCE_PORTS(sym_out, sym_beat_t)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(slot_rd, layer_demap_slot_t)
  `ALM_PNR_SLOT_VIEW_MONITOR_WIRES(slot_view)
  `ALM_PNR_FLAG_SOURCE_WIRES(flag)
  `ALM_PNR_PACKET_DONE_SOURCE_WIRES(packet_done)
  `ALM_PNR_STREAM_SOURCE_WIRES(sym_out, sym_beat_t)

  alm_layer_demap u_layer_demap (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .slots        (slots),
      .slot_rd      (slot_rd),
      .slot_view    (slot_view),
      .flag         (flag),
      .packet_done  (packet_done),
      .sym_out      (sym_out)
  );

endmodule
