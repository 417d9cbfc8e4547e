// =============================================================================
// alm_packet_done_if.sv : layer demapper finished a job's packet
// =============================================================================

interface alm_packet_done_if
  import alm_pkg::*;
();

  logic     valid;
  job_tag_t job;

  modport source(output valid, output job);
  modport sink(input valid, input job);

endinterface
