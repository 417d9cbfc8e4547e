// =============================================================================
// alm_slot_view_if.sv : whole job-slot table for bound checkers
// =============================================================================

// Units never read this view. It reaches them only so that their bound
// checkers can compare against any slot, and synthesis removes it.
interface alm_slot_view_if
  import alm_pkg::*;
();

  job_param_t param  [JOB_SLOTS];
  status_t    status [JOB_SLOTS];

  modport owner(output param, output status);
  modport monitor(input param, input status);

endinterface
