// =============================================================================
// alm_slot_rd_if.sv : job-slot table read port of one unit
// =============================================================================

interface alm_slot_rd_if
  import alm_pkg::*;
#(
    parameter type T = logic
) ();

  logic [SLOT_W-1:0] slot;
  T                  fields;

  modport reader(output slot, input fields);
  modport provider(input slot, output fields);

endinterface
