// =============================================================================
// alm_slot_if.sv : job-slot table view for the units
// =============================================================================

interface alm_slot_if
  import alm_pkg::*;
();

  // slot holds a set-up job; lap is the top bit of its job tag
  logic       [JOB_SLOTS-1:0] ready;
  logic       [JOB_SLOTS-1:0] lap;
  logic       [JOB_SLOTS-1:0] abort;
  logic       [JOB_SLOTS-1:0] wb_done;
  job_param_t                 param   [JOB_SLOTS];
  status_t                    status  [JOB_SLOTS];

  // A tag is live when its slot is ready and the lap bits agree
  function automatic logic live(job_tag_t tag);
    return ready[tag[SLOT_W-1:0]] && (lap[tag[SLOT_W-1:0]] == tag[SLOT_W]);
  endfunction

  modport owner(output ready, output lap, output abort, output wb_done, output param, output status);
  modport reader(input ready, input lap, input abort, input wb_done, input param, input status,
                 import live);

endinterface
