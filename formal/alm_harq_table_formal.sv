// =============================================================================
// alm_harq_table_formal.sv : proof harness for the HARQ fill wait
// =============================================================================

// Sizes: JOB_SLOTS = 8, jobs drawn from HARQ contexts 0 and 1.

module alm_harq_table_formal
  import alm_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             do_setup,
    input logic             setup_ctx,
    input logic             setup_empty,
    input logic             do_retire,
    input logic             do_request,
    input logic             do_skip,
    input logic             do_report,
    input job_tag_t         report_job,
    input logic             report_failed
);

  alm_harq_if harq ();

  logic                 classify_done;
  logic                 classify_retx;
  logic                 classify_lost;
  logic [    COL_W-1:0] classify_hw_old;
  logic [    COL_W-1:0] classify_hw_new;
  logic [JOB_SLOTS-1:0] slot_pending;
  logic [   SLOT_W-1:0] oldest_slot;
  logic [    CTX_W-1:0] slot_ctx        [JOB_SLOTS];
  logic [JOB_SLOTS-1:0] slot_retx;
  logic [JOB_SLOTS-1:0] slot_lost;
  logic                 wb_set;
  logic [   SLOT_W-1:0] wb_set_slot;

  alm_harq_table dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .classify_valid   (1'b0),
      .classify_ctx     ('0),
      .classify_new_ctx (1'b0),
      .classify_rnti    ('0),
      .classify_ndi     (1'b0),
      .classify_bg2     (1'b0),
      .classify_zc      ('0),
      .classify_c       ('0),
      .classify_ncb     ('0),
      .classify_hw      ('0),
      .classify_sb_fmt  ('0),
      .classify_sb_shift('0),
      .classify_done    (classify_done),
      .classify_retx    (classify_retx),
      .classify_lost    (classify_lost),
      .classify_hw_old  (classify_hw_old),
      .classify_hw_new  (classify_hw_new),
      .slot_pending     (slot_pending),
      .oldest_slot      (oldest_slot),
      .slot_ctx         (slot_ctx),
      .slot_retx        (slot_retx),
      .slot_lost        (slot_lost),
      .wb_set           (wb_set),
      .wb_set_slot      (wb_set_slot),
      .harq             (harq)
  );

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Slot table and HARQ manager as job control and the manager drive them
  // ---------------------------------------------------------------------------

  job_tag_t             alloc_tag;
  job_tag_t             retire_tag;
  job_tag_t             fill_tag;
  job_tag_t             in_use;
  logic                 requesting;
  logic [JOB_SLOTS-1:0] occupied;
  logic [JOB_SLOTS-1:0] context_one;
  logic [JOB_SLOTS-1:0] wb_done;
  logic [JOB_SLOTS-1:0] filled;
  logic [JOB_SLOTS-1:0] returned;

  assign in_use      = alloc_tag - retire_tag;
  assign oldest_slot = tag_slot(retire_tag);

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_pending[s] = occupied[s] && !wb_done[s];
      slot_ctx[s]     = CTX_W'(context_one[s]);
    end
  end

  assign slot_retx     = '0;
  assign slot_lost     = '0;
  assign harq.fill_req = requesting;
  assign harq.fill_job = fill_tag;
  assign harq.wb_valid  = do_report;
  assign harq.wb_job    = report_job;
  assign harq.wb_failed = report_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_tag  <= '0;
      retire_tag <= '0;
      fill_tag   <= '0;
      requesting <= 1'b0;
      occupied   <= '0;
      wb_done    <= '0;
      filled     <= '0;
      returned   <= '0;
    end else begin
      if (do_setup) begin
        occupied[tag_slot(alloc_tag)]    <= 1'b1;
        context_one[tag_slot(alloc_tag)] <= setup_ctx;
        wb_done[tag_slot(alloc_tag)]     <= setup_empty;
        returned[tag_slot(alloc_tag)]    <= setup_empty;
        filled[tag_slot(alloc_tag)]      <= 1'b0;
        alloc_tag                        <= tag_next(alloc_tag);
      end
      if (do_retire) begin
        occupied[tag_slot(retire_tag)] <= 1'b0;
        retire_tag                     <= tag_next(retire_tag);
      end
      if (do_request) begin
        requesting <= 1'b1;
      end
      if (harq.fill_ack || do_skip) begin
        requesting                 <= 1'b0;
        filled[tag_slot(fill_tag)] <= 1'b1;
        fill_tag                   <= tag_next(fill_tag);
      end
      if (do_report) begin
        returned[tag_slot(report_job)] <= 1'b1;
      end
      if (wb_set) begin
        wb_done[wb_set_slot] <= 1'b1;
      end
    end
  end

  // Jobs enter and leave in order, a job retires after its write-back, the
  // manager asks for one job with CBs at a time in job order and passes over
  // jobs without, and each job's write-back ends once, after its fill
  m_setup      : assume property (@(posedge clk) !do_setup || in_use != job_tag_t'(JOB_SLOTS));
  m_retire     : assume property (@(posedge clk) !do_retire
                                  || (in_use != '0 && wb_done[oldest_slot]
                                      && filled[oldest_slot]));
  m_request    : assume property (@(posedge clk) !do_request
                                  || (!requesting && job_tag_t'(fill_tag - retire_tag) < in_use
                                      && !wb_done[tag_slot(fill_tag)]));
  m_skip       : assume property (@(posedge clk) !do_skip
                                  || (!requesting && !do_request
                                      && job_tag_t'(fill_tag - retire_tag) < in_use
                                      && wb_done[tag_slot(fill_tag)]));
  m_report     : assume property (@(posedge clk) !do_report
                                  || (job_tag_t'(report_job - retire_tag) < in_use
                                      && filled[tag_slot(report_job)]
                                      && !returned[tag_slot(report_job)]));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [SLOT_W-1:0] fill_slot;
  logic [SLOT_W-1:0] fill_age;
  logic              earlier_owing;

  assign fill_slot = tag_slot(fill_tag);
  assign fill_age  = fill_slot - oldest_slot;

  always_comb begin
    earlier_owing = 1'b0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (occupied[s] && !returned[s] && context_one[s] == context_one[fill_slot]
          && SLOT_W'(SLOT_W'(s) - oldest_slot) < fill_age) begin
        earlier_owing = 1'b1;
      end
    end
  end

  // A first fill waits for every earlier job on its context
  a_fill_wait     : assert property (@(posedge clk) !rst_n || !harq.fill_ack || !earlier_owing);

  // One answer per request
  a_fill_answered : assert property (@(posedge clk) !rst_n || !harq.fill_ack || requesting);

endmodule
