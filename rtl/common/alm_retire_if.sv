// =============================================================================
// alm_retire_if.sv : output DMA retires a job slot
// =============================================================================

interface alm_retire_if
  import alm_pkg::*;
();

  logic     valid;
  job_tag_t job;
  logic     record_err;

  modport source(output valid, output job, output record_err);
  modport sink(input valid, input job, input record_err);

endinterface
