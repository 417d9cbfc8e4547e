// =============================================================================
// alm_out_dma_formal.sv : proof harness for in-order job retirement
// =============================================================================

// Sizes: JOB_SLOTS = 8, transport blocks of at most 2,048 bits, so a job's
// payload is at most eight lines.

module alm_out_dma_formal
  import alm_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          do_setup,
    input job_param_t    setup_param,
    input logic          do_wb_done,
    input logic          payload_valid,
    input payload_beat_t payload_data,
    input logic          status_valid,
    input cb_status_t    status_data,
    input logic          uci_valid,
    input logic          uci_wr_err,
    input logic          aw_ready,
    input logic          w_ready,
    input logic          b_valid,
    input logic [1:0]    b_resp
);

  alm_slot_if                          slots ();
  alm_slot_view_if                     slot_view ();
  alm_slot_rd_if #(.T(out_front_slot_t))  front_rd ();
  alm_slot_rd_if #(.T(out_burst_slot_t))  burst_rd ();
  alm_slot_rd_if #(.T(out_record_slot_t)) record_rd ();
  alm_slot_rd_if #(.T(status_t))          status_rd ();
  alm_stream_if #(.T(payload_beat_t))  payload (.clk(clk), .rst_n(rst_n));
  alm_stream_if #(.T(cb_status_t))     cb_status (.clk(clk), .rst_n(rst_n));
  alm_stream_if #(.T(uci_done_t))      uci_done (.clk(clk), .rst_n(rst_n));
  alm_axi_wr_if                        out_wr ();
  alm_retire_if                        retire ();

  assign payload.valid    = payload_valid;
  assign payload.data     = payload_data;
  assign cb_status.valid  = status_valid;
  assign cb_status.data   = status_data;
  assign out_wr.aw_ready  = aw_ready;
  assign out_wr.w_ready   = w_ready;
  assign out_wr.b_valid   = b_valid;
  assign out_wr.b_resp    = b_resp;

  alm_out_dma dut (.*);

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Slot table as job control drives it
  // ---------------------------------------------------------------------------

  job_tag_t                   setup_tag;
  job_tag_t                   retired_tag;
  job_tag_t                   reported_tag;
  job_tag_t                   in_use;
  logic       [JOB_SLOTS-1:0] ready;
  logic       [JOB_SLOTS-1:0] lap;
  logic       [JOB_SLOTS-1:0] wb_done;
  job_param_t [JOB_SLOTS-1:0] param;
  logic       [          2:0] writes_open;

  assign in_use = setup_tag - retired_tag;

  assign uci_done.valid       = uci_valid;
  assign uci_done.data.job    = reported_tag;
  assign uci_done.data.wr_err = uci_wr_err;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_view.param[s]  = param[s];
      slot_view.status[s] = '0;
    end
  end

  // Front, burst and record ports registered as in job control, with a
  // setup write to their slot passed through
  job_param_t front_next;
  job_param_t burst_next;
  job_param_t record_next;

  assign front_next  = (rst_n && do_setup && (tag_slot(setup_tag) == front_rd.slot)) ? setup_param
                     : param[front_rd.slot];
  assign burst_next  = (rst_n && do_setup && (tag_slot(setup_tag) == burst_rd.slot)) ? setup_param
                     : param[burst_rd.slot];
  assign record_next = (rst_n && do_setup && (tag_slot(setup_tag) == record_rd.slot)) ? setup_param
                     : param[record_rd.slot];

  always_ff @(posedge clk) begin
    front_rd.fields  <= out_front_slot(front_next);
    burst_rd.fields  <= out_burst_slot(burst_next);
    record_rd.fields <= out_record_slot(record_next);
  end

  assign status_rd.fields = '0;

  assign slots.ready   = ready;
  assign slots.lap     = lap;
  assign slots.abort   = '0;
  assign slots.wb_done = wb_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_tag   <= '0;
      retired_tag <= '0;
      reported_tag <= '0;
      ready       <= '0;
      lap         <= '0;
      wb_done     <= '0;
      writes_open <= '0;
    end else begin
      if (do_setup) begin
        ready[tag_slot(setup_tag)]   <= 1'b1;
        lap[tag_slot(setup_tag)]     <= setup_tag[SLOT_W];
        wb_done[tag_slot(setup_tag)] <= (setup_param.c == '0);
        param[tag_slot(setup_tag)]   <= setup_param;
        setup_tag                    <= tag_next(setup_tag);
      end
      if (do_wb_done) begin
        wb_done[tag_slot(retired_tag)] <= 1'b1;
      end
      if (retire.valid) begin
        ready[tag_slot(retire.job)] <= 1'b0;
        retired_tag                 <= tag_next(retired_tag);
      end
      if (uci_valid && uci_done.ready) begin
        reported_tag <= tag_next(reported_tag);
      end
      writes_open <= writes_open + 3'(out_wr.w_valid && w_ready && out_wr.w_last)
                     - 3'(b_valid && out_wr.b_ready);
    end
  end

  // Jobs are set up in order into free slots with small blocks (a written-off
  // or rejected job has no CBs, as job setup writes it), the oldest
  // job's write-back may end at any time, and the memory answers only
  // bursts whose data it has taken
  m_setup   : assume property (@(posedge clk) !do_setup
                               || (in_use != job_tag_t'(JOB_SLOTS)
                                   && !ready[tag_slot(setup_tag)]
                                   && setup_param.tbs < TBS_W'(2048)
                                   && setup_param.c <= CB_CNT_W'(2)
                                   && (!(setup_param.no_record || setup_param.param_err)
                                       || setup_param.c == '0)));
  m_wb_done : assume property (@(posedge clk) !do_wb_done || in_use != '0);
  m_b_valid : assume property (@(posedge clk) !b_valid || writes_open != '0);
  m_b_hold  : assume property (@(posedge clk) first || !$past(b_valid && !out_wr.b_ready)
                               || b_valid);

  // The UCI writer reports set-up jobs, one each in job order, and holds a
  // report until it is taken
  m_uci     : assume property (@(posedge clk) !uci_valid || reported_tag != setup_tag);
  m_uci_hold: assume property (@(posedge clk) first || !$past(uci_valid && !uci_done.ready)
                               || (uci_valid && uci_wr_err == $past(uci_wr_err)));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Every job retires exactly once, in job order, while it holds its slot
  a_retire_order : assert property (@(posedge clk) !rst_n || !retire.valid
                                    || (retire.job == retired_tag && in_use != '0));

  // A job with CBs retires only after its write-back has ended
  a_retire_wb    : assert property (@(posedge clk) !rst_n || !retire.valid
                                    || wb_done[tag_slot(retire.job)]);

  // A job retires only after its UCI report has been taken
  a_retire_uci   : assert property (@(posedge clk) !rst_n || !retire.valid
                                    || reported_tag != retired_tag);

endmodule
