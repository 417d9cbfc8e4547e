// =============================================================================
// alm_harq_if.sv : HARQ manager to context table handshakes
// =============================================================================

interface alm_harq_if
  import alm_pkg::*;
();

  // FILL-time class of a job's first CB
  logic     fill_req;
  job_tag_t fill_job;
  logic     fill_ack;
  logic     fill_as_new;
  logic     fill_lost;

  // all write-back responses of a job returned, or its write-back stopped
  logic     wb_valid;
  job_tag_t wb_job;
  logic     wb_failed;

  modport manager(output fill_req, output fill_job, input fill_ack, input fill_as_new,
                  input fill_lost, output wb_valid, output wb_job, output wb_failed);
  modport contexts(input fill_req, input fill_job, output fill_ack, output fill_as_new,
                output fill_lost, input wb_valid, input wb_job, input wb_failed);

endinterface
