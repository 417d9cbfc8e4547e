// =============================================================================
// alm_uci_store.sv : per-slot UCI parameters for the UCI units
// =============================================================================

module alm_uci_store
  import alm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // job setup
    input logic                   write,
    input uci_param_t             write_param,
    // read ports
          alm_slot_rd_if.provider uci_map_rd,
          alm_slot_rd_if.provider uci_out_rd
);

  // Setup fills slots in tag order, so a count of writes names the slot, as
  // in the slot table.
  job_tag_t                write_tag;
  logic       [SLOT_W-1:0] write_slot;
  uci_param_t              entry      [JOB_SLOTS];

  assign write_slot = tag_slot(write_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_tag <= '0;
    end else if (write) begin
      write_tag <= tag_next(write_tag);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (write && (write_slot == SLOT_W'(s))) begin
        entry[s] <= write_param;
      end
    end
  end

  assign uci_map_rd.fields = entry[uci_map_rd.slot];
  assign uci_out_rd.fields = entry[uci_out_rd.slot];

endmodule
