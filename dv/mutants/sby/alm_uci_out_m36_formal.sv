// =============================================================================
// alm_uci_out_m36_formal.sv : job entry loads of the UCI writer, mutant m36
// =============================================================================

// The writer's job_base and job_bytes are read only in JOB_SPLIT and
// JOB_PLACE. The harness keeps shadow copies loaded the way the original RTL
// loads them, in JOB_READ, and asserts that the writer's own registers equal
// them in those two states. Slots are set up and freed in tag order as in job
// control. An entry is written only into a slot that is not ready, and a slot
// is freed only after the writer has reported its job.
module alm_uci_out_m36_formal
  import alm_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            setup,
    input uci_param_t                      setup_param,
    input logic                            free,
    input logic                            in_valid,
    input uci_beat_t                       in_data,
    input logic                            aw_ready,
    input logic                            w_ready,
    input logic                            b_valid,
    input logic [                     1:0] b_resp,
    input logic                            done_ready,
    input logic [           JOB_SLOTS-1:0] abort
);

  // Writer states and line size, as in the writer
  localparam logic [2:0] JobWait = 3'd0;
  localparam logic [2:0] JobRead = 3'd1;
  localparam logic [2:0] JobSplit = 3'd2;
  localparam logic [2:0] JobPlace = 3'd3;
  localparam int LineShift = $clog2(AXI_DATA_W / 8);

  alm_slot_if slots ();
  alm_slot_rd_if #(.T(uci_param_t)) uci_rd ();
  alm_stream_if #(.T(uci_beat_t)) uci_in (.clk(clk), .rst_n(rst_n));
  alm_stream_if #(.T(uci_done_t)) done_out (.clk(clk), .rst_n(rst_n));
  alm_axi_wr_if uci_wr ();

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Slot table and UCI store
  // ---------------------------------------------------------------------------

  job_tag_t                   setup_tag;
  job_tag_t                   free_tag;
  job_tag_t                   done_tag;
  logic       [JOB_SLOTS-1:0] ready;
  logic       [JOB_SLOTS-1:0] lap;
  uci_param_t                 entry      [JOB_SLOTS];
  logic                       done_fire;

  assign done_fire = done_out.valid && done_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_tag <= '0;
      free_tag  <= '0;
      done_tag  <= '0;
      ready     <= '0;
      lap       <= '0;
    end else begin
      if (setup) begin
        setup_tag                   <= tag_next(setup_tag);
        ready[tag_slot(setup_tag)]  <= 1'b1;
        lap[tag_slot(setup_tag)]    <= setup_tag[SLOT_W];
      end
      if (free) begin
        free_tag                    <= tag_next(free_tag);
        ready[tag_slot(free_tag)]   <= 1'b0;
      end
      if (done_fire) begin
        done_tag <= tag_next(done_tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      entry[tag_slot(setup_tag)] <= setup_param;
    end
  end

  m_setup_free_slot : assume property (@(posedge clk) !setup || !ready[tag_slot(setup_tag)]);
  m_free_reported   : assume property (@(posedge clk) !free || (free_tag != done_tag));

  assign slots.ready   = ready;
  assign slots.lap     = lap;
  assign slots.abort   = abort;
  assign slots.wb_done = '0;
  assign uci_rd.fields = entry[uci_rd.slot];

  assign uci_in.valid    = in_valid;
  assign uci_in.data     = in_data;
  assign uci_wr.aw_ready = aw_ready;
  assign uci_wr.w_ready  = w_ready;
  assign uci_wr.b_valid  = b_valid;
  assign uci_wr.b_resp   = b_resp;
  assign done_out.ready  = done_ready;

  alm_uci_out #(
      .SEGMENT_BEATS(2),
      .OUTSTANDING  (2)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slots   (slots),
      .uci_rd  (uci_rd),
      .uci_in  (uci_in),
      .uci_wr  (uci_wr),
      .done_out(done_out)
  );

  // ---------------------------------------------------------------------------
  // Tag order
  // ---------------------------------------------------------------------------

  // Distances from the oldest set-up tag, in the order free, done, report, job, setup
  logic [SEQ_W-1:0] done_ahead;
  logic [SEQ_W-1:0] report_ahead;
  logic [SEQ_W-1:0] job_ahead;
  logic [SEQ_W-1:0] setup_ahead;

  assign done_ahead   = done_tag - free_tag;
  assign report_ahead = dut.u_issue.report_tag - free_tag;
  assign job_ahead    = dut.job_tag - free_tag;
  assign setup_ahead  = setup_tag - free_tag;

  a_order   : assert property (@(posedge clk) !rst_n
                               || (done_ahead <= report_ahead && report_ahead <= job_ahead
                                   && job_ahead <= setup_ahead && setup_ahead <= SEQ_W'(JOB_SLOTS)));
  a_done    : assert property (@(posedge clk) !rst_n
                               || (report_ahead == done_ahead + SEQ_W'(done_out.valid)));
  a_done_tag : assert property (@(posedge clk) !rst_n || !done_out.valid
                                || (done_out.data.job == done_tag));

  // Exactly the slots of tags from free_tag up to setup_tag are ready, with their lap
  logic [JOB_SLOTS-1:0] held;
  logic [JOB_SLOTS-1:0] held_lap;

  always_comb begin
    held     = '0;
    held_lap = '0;
    for (int t = 0; t < JOB_SLOTS; t++) begin
      if (SEQ_W'(t) < setup_ahead) begin
        held[tag_slot(free_tag + SEQ_W'(t))]     = 1'b1;
        held_lap[tag_slot(free_tag + SEQ_W'(t))] = job_tag_t'(free_tag + SEQ_W'(t)) >> SLOT_W;
      end
    end
  end

  a_ready   : assert property (@(posedge clk) !rst_n || (ready == held));
  a_lap     : assert property (@(posedge clk) !rst_n || ((lap & held) == held_lap));

  // A job past JOB_WAIT has its tag live
  a_live    : assert property (@(posedge clk) !rst_n || (dut.job_state == JobWait)
                               || (job_ahead < setup_ahead));

  // ---------------------------------------------------------------------------
  // Entry loads
  // ---------------------------------------------------------------------------

  logic [AXI_ADDR_W-1:0] shadow_addr;
  logic [2:0][UCI_BYTES_W-1:0] shadow_bytes;
  logic [2:0][UCI_BYTES_W-1:0] job_bytes;

  // Class sizes of the writer, one entry per class
  always_comb begin
    for (int c = 0; c < 3; c++) begin
      job_bytes[c] = dut.job_bytes[c];
    end
  end

  always_ff @(posedge clk) begin
    if (dut.job_state == JobRead) begin
      shadow_addr     <= uci_rd.fields.uci_addr;
      shadow_bytes[0] <= uci_rd.fields.ack_bytes;
      shadow_bytes[1] <= uci_rd.fields.csi1_bytes;
      shadow_bytes[2] <= uci_rd.fields.csi2_bytes;
    end
  end

  // In JOB_READ the writer must already hold the entry it is reading
  a_read    : assert property (@(posedge clk) !rst_n || (dut.job_state != JobRead)
                               || (job_bytes[0] == uci_rd.fields.ack_bytes
                                   && job_bytes[1] == uci_rd.fields.csi1_bytes
                                   && job_bytes[2] == uci_rd.fields.csi2_bytes
                                   && dut.job_base == uci_rd.fields.uci_addr[AXI_ADDR_W-1:LineShift]));
  a_split   : assert property (@(posedge clk) !rst_n || (dut.job_state != JobSplit)
                               || (job_bytes[0] == shadow_bytes[0]
                                   && job_bytes[1] == shadow_bytes[1]
                                   && job_bytes[2] == shadow_bytes[2]));
  a_place   : assert property (@(posedge clk) !rst_n || (dut.job_state != JobPlace)
                               || (job_bytes[0] == shadow_bytes[0]
                                   && job_bytes[1] == shadow_bytes[1]
                                   && job_bytes[2] == shadow_bytes[2]
                                   && dut.job_base == shadow_addr[AXI_ADDR_W-1:LineShift]));

endmodule
