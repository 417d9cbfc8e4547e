// =============================================================================
// alm_flag_if.sv : status flags raised by a unit for a job
// =============================================================================

interface alm_flag_if
  import alm_pkg::*;
();

  logic     valid;
  job_tag_t job;
  status_t  flags;

  modport source(output valid, output job, output flags);
  modport sink(input valid, input job, input flags);

endinterface
