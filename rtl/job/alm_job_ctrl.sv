// =============================================================================
// alm_job_ctrl.sv : job control, slot table and retirement
// =============================================================================

module alm_job_ctrl
  import alm_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // AXI4-Lite slave
    input  logic                [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                [            2:0] s_axil_awprot,
    input  logic                                  s_axil_awvalid,
    output logic                                  s_axil_awready,
    input  logic                [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic                [            3:0] s_axil_wstrb,
    input  logic                                  s_axil_wvalid,
    output logic                                  s_axil_wready,
    output logic                [            1:0] s_axil_bresp,
    output logic                                  s_axil_bvalid,
    input  logic                                  s_axil_bready,
    input  logic                [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                [            2:0] s_axil_arprot,
    input  logic                                  s_axil_arvalid,
    output logic                                  s_axil_arready,
    output logic                [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic                [            1:0] s_axil_rresp,
    output logic                                  s_axil_rvalid,
    input  logic                                  s_axil_rready,
    // units
           alm_axi_rd_if.master                   desc_rd,
           alm_slot_if.owner                      slots,
           alm_flag_if.sink                       fe_flag,
           alm_flag_if.sink                       harq_flag,
           alm_harq_if.contexts                   harq,
           alm_retire_if.sink                     retire,
    output logic                                  irq
);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic                  enable;
  logic                  resume;
  logic                  skip;
  logic [AXI_ADDR_W-1:6] ring_base;
  logic [          15:0] ring_size;
  logic [          15:0] ring_tail;
  logic [          15:0] ring_head;
  logic                  head_load;
  logic [          15:0] head_value;
  logic                  head_locked;
  logic [    CLIP_W-1:0] llr_clip;
  logic [  OFFSET_W-1:0] ms_offset;
  logic                  abort_valid;
  logic [          15:0] abort_index;
  logic                  abort_all;
  logic                  busy;
  logic                  halted;
  logic                  reading;
  logic [           3:0] jobs;
  logic                  desc_error;
  logic                  job_retired;
  logic                  record_error;

  alm_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .enable        (enable),
      .resume        (resume),
      .skip          (skip),
      .ring_base     (ring_base),
      .ring_size     (ring_size),
      .ring_tail     (ring_tail),
      .ring_head     (ring_head),
      .head_load     (head_load),
      .head_value    (head_value),
      .head_locked   (head_locked),
      .llr_clip      (llr_clip),
      .ms_offset     (ms_offset),
      .abort_valid   (abort_valid),
      .abort_index   (abort_index),
      .abort_all     (abort_all),
      .busy          (busy),
      .halted        (halted),
      .jobs          (jobs),
      .desc_error    (desc_error),
      .job_retired   (job_retired),
      .record_error  (record_error),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------

  logic                slot_free;
  logic                alloc;
  logic [        15:0] alloc_index;
  logic                desc_valid;
  logic                desc_ready;
  logic [       511:0] desc_words;
  logic [        15:0] desc_index;
  logic                desc_skip;
  logic [  CLIP_W-1:0] desc_llr_clip;
  logic [OFFSET_W-1:0] desc_ms_offset;

  alm_desc_fetch u_desc_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .resume        (resume),
      .skip          (skip),
      .ring_base     (ring_base),
      .ring_size     (ring_size),
      .ring_tail     (ring_tail),
      .ring_head     (ring_head),
      .head_load     (head_load),
      .head_value    (head_value),
      .head_locked   (head_locked),
      .llr_clip      (llr_clip),
      .ms_offset     (ms_offset),
      .halted        (halted),
      .reading       (reading),
      .desc_error    (desc_error),
      .slot_free     (slot_free),
      .alloc         (alloc),
      .alloc_index   (alloc_index),
      .desc_rd       (desc_rd),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_words    (desc_words),
      .desc_index    (desc_index),
      .desc_skip     (desc_skip),
      .desc_llr_clip (desc_llr_clip),
      .desc_ms_offset(desc_ms_offset)
  );

  // Retirement reaches the register file a cycle late, so the count and the
  // interrupt status are off the output DMA's response path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_retired  <= 1'b0;
      record_error <= 1'b0;
    end else begin
      job_retired  <= retire.valid;
      record_error <= retire.valid && retire.record_err;
    end
  end

  // ---------------------------------------------------------------------------
  // Setup and HARQ contexts
  // ---------------------------------------------------------------------------

  job_tag_t                  setup_tag;
  logic                      setup_write;
  job_param_t                setup_param;
  logic                      classify_valid;
  logic       [   CTX_W-1:0] classify_ctx;
  logic                      classify_new_ctx;
  logic       [        15:0] classify_rnti;
  logic                      classify_ndi;
  logic                      classify_bg2;
  logic       [    ZC_W-1:0] classify_zc;
  logic       [CB_CNT_W-1:0] classify_c;
  logic       [   NCB_W-1:0] classify_ncb;
  logic       [   COL_W-1:0] classify_hw;
  logic                      classify_done;
  logic                      classify_retx;
  logic                      classify_lost;
  logic       [   COL_W-1:0] classify_hw_old;
  logic       [   COL_W-1:0] classify_hw_new;

  alm_job_setup u_job_setup (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_words      (desc_words),
      .desc_index      (desc_index),
      .desc_skip       (desc_skip),
      .desc_llr_clip   (desc_llr_clip),
      .desc_ms_offset  (desc_ms_offset),
      .classify_valid  (classify_valid),
      .classify_ctx    (classify_ctx),
      .classify_new_ctx(classify_new_ctx),
      .classify_rnti   (classify_rnti),
      .classify_ndi    (classify_ndi),
      .classify_bg2    (classify_bg2),
      .classify_zc     (classify_zc),
      .classify_c      (classify_c),
      .classify_ncb    (classify_ncb),
      .classify_hw     (classify_hw),
      .classify_done   (classify_done),
      .classify_retx   (classify_retx),
      .classify_lost   (classify_lost),
      .classify_hw_old (classify_hw_old),
      .classify_hw_new (classify_hw_new),
      .slot_write      (setup_write),
      .slot_param      (setup_param)
  );

  logic [JOB_SLOTS-1:0] slot_pending;
  logic [   SLOT_W-1:0] oldest_slot;
  logic [    CTX_W-1:0] slot_ctx     [JOB_SLOTS];
  logic [JOB_SLOTS-1:0] slot_retx;
  logic [JOB_SLOTS-1:0] slot_lost;
  logic                 wb_set;
  logic [   SLOT_W-1:0] wb_set_slot;

  alm_harq_table u_harq_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .classify_valid  (classify_valid),
      .classify_ctx    (classify_ctx),
      .classify_new_ctx(classify_new_ctx),
      .classify_rnti   (classify_rnti),
      .classify_ndi    (classify_ndi),
      .classify_bg2    (classify_bg2),
      .classify_zc     (classify_zc),
      .classify_c      (classify_c),
      .classify_ncb    (classify_ncb),
      .classify_hw     (classify_hw),
      .classify_done   (classify_done),
      .classify_retx   (classify_retx),
      .classify_lost   (classify_lost),
      .classify_hw_old (classify_hw_old),
      .classify_hw_new (classify_hw_new),
      .slot_pending    (slot_pending),
      .oldest_slot     (oldest_slot),
      .slot_ctx        (slot_ctx),
      .slot_retx       (slot_retx),
      .slot_lost       (slot_lost),
      .wb_set          (wb_set),
      .wb_set_slot     (wb_set_slot),
      .harq            (harq)
  );

  // ---------------------------------------------------------------------------
  // Slot allocation and retirement
  // ---------------------------------------------------------------------------

  // Tags are allocated at fetch completion and retired by the output DMA,
  // both in order, so the slots in use form a ring from retire_tag.
  job_tag_t                   alloc_tag;
  job_tag_t                   retire_tag;
  job_tag_t                   in_use;
  logic       [JOB_SLOTS-1:0] occupied;
  logic       [         15:0] slot_index [JOB_SLOTS];
  logic       [JOB_SLOTS-1:0] ready;
  logic       [JOB_SLOTS-1:0] lap;
  logic       [JOB_SLOTS-1:0] abort;
  logic       [JOB_SLOTS-1:0] wb_done;
  job_param_t                 param      [JOB_SLOTS];
  status_t                    status     [JOB_SLOTS];

  assign in_use      = alloc_tag - retire_tag;
  assign slot_free   = (in_use != job_tag_t'(JOB_SLOTS));
  assign jobs        = 4'(in_use);
  assign busy        = (in_use != '0) || reading;
  assign oldest_slot = tag_slot(retire_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_tag  <= '0;
      retire_tag <= '0;
      setup_tag  <= '0;
    end else begin
      if (alloc) begin
        alloc_tag <= tag_next(alloc_tag);
      end
      if (retire.valid) begin
        retire_tag <= tag_next(retire_tag);
      end
      if (setup_write) begin
        setup_tag <= tag_next(setup_tag);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  logic    [SLOT_W-1:0] alloc_slot;
  logic    [SLOT_W-1:0] setup_slot;
  logic    [SLOT_W-1:0] retire_slot;
  logic    [SLOT_W-1:0] fe_slot;
  logic    [SLOT_W-1:0] harq_slot;
  status_t              setup_flags;
  logic                 setup_wb_done;

  assign alloc_slot    = tag_slot(alloc_tag);
  assign setup_slot    = tag_slot(setup_tag);
  assign retire_slot   = tag_slot(retire.job);
  assign fe_slot       = tag_slot(fe_flag.job);
  assign harq_slot     = tag_slot(harq_flag.job);
  assign setup_wb_done = (setup_param.c == '0);

  always_comb begin
    setup_flags                 = '0;
    setup_flags[FLAG_PARAM_ERR] = setup_param.param_err;
    setup_flags[FLAG_HARQ_LOST] = setup_param.harq_lost;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      ready    <= '0;
      lap      <= '0;
      abort    <= '0;
      wb_done  <= '0;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        status[s] <= '0;
      end
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        // Abort by descriptor index, only for jobs in slots
        if (abort_valid && occupied[s] && (abort_all || (slot_index[s] == abort_index))) begin
          abort[s] <= 1'b1;
        end

        // Flags raised by the units
        status[s] <= status[s]
            | ((fe_flag.valid && (fe_slot == SLOT_W'(s))) ? fe_flag.flags : '0)
            | ((harq_flag.valid && (harq_slot == SLOT_W'(s))) ? harq_flag.flags : '0);

        if (wb_set && (wb_set_slot == SLOT_W'(s))) begin
          wb_done[s] <= 1'b1;
        end

        if (setup_write && (setup_slot == SLOT_W'(s))) begin
          ready[s]   <= 1'b1;
          lap[s]     <= setup_tag[SLOT_W];
          wb_done[s] <= setup_wb_done;
          status[s]  <= setup_flags;
        end

        if (retire.valid && (retire_slot == SLOT_W'(s))) begin
          occupied[s] <= 1'b0;
          ready[s]    <= 1'b0;
        end

        if (alloc && (alloc_slot == SLOT_W'(s))) begin
          occupied[s] <= 1'b1;
          abort[s]    <= 1'b0;
        end
      end
    end
  end

  // Slots are separate registers, written once at setup, because every unit
  // reads all of them in parallel.
  always_ff @(posedge clk) begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (alloc && (alloc_slot == SLOT_W'(s))) begin
        slot_index[s] <= alloc_index;
      end
      if (setup_write && (setup_slot == SLOT_W'(s))) begin
        param[s] <= setup_param;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot view
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_ctx[s]     = param[s].ctx;
      slot_retx[s]    = param[s].harq_retx;
      slot_lost[s]    = param[s].harq_lost;
      slot_pending[s] = occupied[s] && ready[s] && !wb_done[s];
    end
  end

  assign slots.ready   = ready;
  assign slots.lap     = lap;
  assign slots.abort   = abort;
  assign slots.wb_done = wb_done;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slots.param[s]  = param[s];
      slots.status[s] = status[s] | (STATUS_W'(abort[s]) << FLAG_ABORTED);
    end
  end

endmodule
