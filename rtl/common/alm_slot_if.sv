// =============================================================================
// alm_slot_if.sv : per-slot job state seen by every unit
// =============================================================================

interface alm_slot_if
  import alm_pkg::*;
();

  // slot holds a set-up job; lap is the top bit of its job tag
  logic [JOB_SLOTS-1:0] ready;
  logic [JOB_SLOTS-1:0] lap;
  logic [JOB_SLOTS-1:0] abort;
  logic [JOB_SLOTS-1:0] wb_done;

  modport owner(output ready, output lap, output abort, output wb_done);
  modport reader(input ready, input lap, input abort, input wb_done);

endinterface
