// =============================================================================
// alm_pnr_job_slots.sv : job-slot table with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_job_slots
  import alm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // allocation at fetch, setup and abort
    input  logic                  alloc,
    input  logic [          15:0] alloc_index,
    output logic                  slot_free,
    output job_tag_t              in_use,
    input  logic                  setup_write,
    input  job_param_t            setup_param,
    input  logic                  abort_valid,
    input  logic [          15:0] abort_index,
    input  logic                  abort_all,
    // HARQ context table
    output logic [ JOB_SLOTS-1:0] slot_pending,
    output logic [    SLOT_W-1:0] oldest_slot,
    output logic [     CTX_W-1:0] slot_ctx     [JOB_SLOTS],
    output logic [ JOB_SLOTS-1:0] slot_retx,
    output logic [ JOB_SLOTS-1:0] slot_lost,
    input  logic                  wb_set,
    input  logic [    SLOT_W-1:0] wb_set_slot,
    // unit reports
    `ALM_PNR_FLAG_SINK_PORTS(fe_flag),
    `ALM_PNR_FLAG_SINK_PORTS(harq_flag),
    `ALM_PNR_FLAG_SINK_PORTS(tp_flag),
    `ALM_PNR_RETIRE_SINK_PORTS(retire),
    `ALM_PNR_PACKET_DONE_SINK_PORTS(packet_done),
    // slot state and read ports
    `ALM_PNR_SLOTS_OWNER_PORTS(slots),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(layer_demap_rd, layer_demap_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(soft_demap_rd, soft_demap_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(tp_rd, tp_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(descrambler_rd, descrambler_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(cb_split_rd, cb_split_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(rr_rd, rr_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(prefetch_rd, prefetch_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(writeback_rd, writeback_slot_t),
    input  logic       [DEC_CORES-1:0][SLOT_W-1:0] ldpc_rd_slot,
    output ldpc_slot_t [DEC_CORES-1:0]             ldpc_rd_fields,
    input  logic       [DEC_CORES-1:0][SLOT_W-1:0] crc_rd_slot,
    output crc_slot_t  [DEC_CORES-1:0]             crc_rd_fields,
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(unpack_rd, unpack_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(pack_rd, pack_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(front_rd, out_front_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(burst_rd, out_burst_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(record_rd, out_record_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(status_rd, status_t)
);

  `ALM_PNR_FLAG_SINK_WIRES(fe_flag)
  `ALM_PNR_FLAG_SINK_WIRES(harq_flag)
  `ALM_PNR_FLAG_SINK_WIRES(tp_flag)
  `ALM_PNR_RETIRE_SINK_WIRES(retire)
  `ALM_PNR_PACKET_DONE_SINK_WIRES(packet_done)

  // Decoder and CB CRC read ports, one per core
  alm_slot_rd_if #(.T(ldpc_slot_t)) ldpc_rd[DEC_CORES] ();
  alm_slot_rd_if #(.T(crc_slot_t)) crc_rd[DEC_CORES] ();

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core_rd
    assign ldpc_rd[c].slot   = ldpc_rd_slot[c];
    assign ldpc_rd_fields[c] = ldpc_rd[c].fields;
    assign crc_rd[c].slot    = crc_rd_slot[c];
    assign crc_rd_fields[c]  = crc_rd[c].fields;
  end

  `ALM_PNR_SLOTS_OWNER_WIRES(slots)
  `ALM_PNR_SLOT_VIEW_OWNER_WIRES(slot_view)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(layer_demap_rd, layer_demap_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(soft_demap_rd, soft_demap_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(tp_rd, tp_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(descrambler_rd, descrambler_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(cb_split_rd, cb_split_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(rr_rd, rr_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(prefetch_rd, prefetch_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(writeback_rd, writeback_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(unpack_rd, unpack_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(pack_rd, pack_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(front_rd, out_front_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(burst_rd, out_burst_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(record_rd, out_record_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(status_rd, status_t)

  alm_job_slots u_job_slots (.*);

endmodule
