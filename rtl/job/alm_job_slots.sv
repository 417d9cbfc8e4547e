// =============================================================================
// alm_job_slots.sv : job-slot table, retirement and unit read ports
// =============================================================================

module alm_job_slots
  import alm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // allocation at fetch, setup and abort
    input  logic                                   alloc,
    input  logic                   [         15:0] alloc_index,
    output logic                                   slot_free,
    output job_tag_t                               in_use,
    input  logic                                   setup_write,
    input  job_param_t                             setup_param,
    input  logic                                   abort_valid,
    input  logic                   [         15:0] abort_index,
    input  logic                                   abort_all,
    // HARQ context table
    output logic                   [JOB_SLOTS-1:0] slot_pending,
    output logic                   [   SLOT_W-1:0] oldest_slot,
    output logic                   [    CTX_W-1:0] slot_ctx      [JOB_SLOTS],
    output logic                   [JOB_SLOTS-1:0] slot_retx,
    output logic                   [JOB_SLOTS-1:0] slot_lost,
    input  logic                                   wb_set,
    input  logic                   [   SLOT_W-1:0] wb_set_slot,
    // unit reports
           alm_flag_if.sink                        fe_flag,
           alm_flag_if.sink                        harq_flag,
           alm_flag_if.sink                        tp_flag,
           alm_retire_if.sink                      retire,
           alm_packet_done_if.sink                 packet_done,
    // slot state and read ports
           alm_slot_if.owner                       slots,
           alm_slot_view_if.owner                  slot_view,
           alm_slot_rd_if.provider                 layer_demap_rd,
           alm_slot_rd_if.provider                 soft_demap_rd,
           alm_slot_rd_if.provider                 tp_rd,
           alm_slot_rd_if.provider                 descrambler_rd,
           alm_slot_rd_if.provider                 cb_split_rd,
           alm_slot_rd_if.provider                 rr_rd,
           alm_slot_rd_if.provider                 prefetch_rd,
           alm_slot_rd_if.provider                 writeback_rd,
           alm_slot_rd_if.provider                 ldpc_rd       [DEC_CORES],
           alm_slot_rd_if.provider                 crc_rd        [DEC_CORES],
           alm_slot_rd_if.provider                 unpack_rd,
           alm_slot_rd_if.provider                 pack_rd,
           alm_slot_rd_if.provider                 front_rd,
           alm_slot_rd_if.provider                 burst_rd,
           alm_slot_rd_if.provider                 record_rd,
           alm_slot_rd_if.provider                 status_rd
);

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  // Tags are allocated at fetch completion, retired by the output DMA and
  // freed, all in order, so the slots in use form a ring from free_tag. A slot
  // is freed once its job has retired and its packet has been taken, which
  // holds a rejected or written-off job's slot after it retires until the
  // layer demapper has dropped its packet.
  job_tag_t                   alloc_tag;
  job_tag_t                   retire_tag;
  job_tag_t                   free_tag;
  job_tag_t                   setup_tag;
  logic       [JOB_SLOTS-1:0] occupied;
  logic       [JOB_SLOTS-1:0] retired;
  logic       [JOB_SLOTS-1:0] input_done;
  logic       [JOB_SLOTS-1:0] retire_hit;
  logic       [JOB_SLOTS-1:0] done_hit;
  logic       [JOB_SLOTS-1:0] freeing;
  logic       [         15:0] slot_index [JOB_SLOTS];
  logic       [JOB_SLOTS-1:0] ready;
  logic       [JOB_SLOTS-1:0] lap;
  logic       [JOB_SLOTS-1:0] abort;
  logic       [JOB_SLOTS-1:0] wb_done;
  job_param_t                 param      [JOB_SLOTS];
  status_t                    status     [JOB_SLOTS];

  assign in_use      = alloc_tag - free_tag;
  assign slot_free   = (in_use != job_tag_t'(JOB_SLOTS));
  assign oldest_slot = tag_slot(retire_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_tag  <= '0;
      retire_tag <= '0;
      free_tag   <= '0;
      setup_tag  <= '0;
    end else begin
      if (alloc) begin
        alloc_tag <= tag_next(alloc_tag);
      end
      if (retire.valid) begin
        retire_tag <= tag_next(retire_tag);
      end
      if (freeing != '0) begin
        free_tag <= tag_next(free_tag);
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
  logic    [SLOT_W-1:0] done_slot;
  logic    [SLOT_W-1:0] fe_slot;
  logic    [SLOT_W-1:0] harq_slot;
  logic    [SLOT_W-1:0] tp_slot_index;
  status_t              setup_flags;
  logic                 setup_wb_done;

  assign alloc_slot    = tag_slot(alloc_tag);
  assign setup_slot    = tag_slot(setup_tag);
  assign retire_slot   = tag_slot(retire.job);
  assign done_slot     = tag_slot(packet_done.job);
  assign fe_slot       = tag_slot(fe_flag.job);
  assign harq_slot     = tag_slot(harq_flag.job);
  assign tp_slot_index = tag_slot(tp_flag.job);
  assign setup_wb_done = (setup_param.c == '0);

  always_comb begin
    setup_flags                 = '0;
    setup_flags[FLAG_PARAM_ERR] = setup_param.param_err;
    setup_flags[FLAG_HARQ_LOST] = setup_param.harq_lost;
  end

  // Retirement and packet end both come in tag order, so the slot that frees
  // is always the one at free_tag, and at most one frees in a cycle.
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      retire_hit[s] = retire.valid && (retire_slot == SLOT_W'(s));
      done_hit[s]   = packet_done.valid && (done_slot == SLOT_W'(s));
      freeing[s]    = (retired[s] || retire_hit[s]) && (input_done[s] || done_hit[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied   <= '0;
      ready      <= '0;
      lap        <= '0;
      abort      <= '0;
      wb_done    <= '0;
      retired    <= '0;
      input_done <= '0;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        status[s] <= '0;
      end
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        // Abort by descriptor index, only for jobs in slots that have not
        // retired. A held slot's job has retired already.
        if (abort_valid && occupied[s] && !retired[s]
            && (abort_all || (slot_index[s] == abort_index))) begin
          abort[s] <= 1'b1;
        end

        // Flags raised by the units
        status[s] <= status[s]
            | ((fe_flag.valid && (fe_slot == SLOT_W'(s))) ? fe_flag.flags : '0)
            | ((harq_flag.valid && (harq_slot == SLOT_W'(s))) ? harq_flag.flags : '0)
            | ((tp_flag.valid && (tp_slot_index == SLOT_W'(s))) ? tp_flag.flags : '0);

        if (wb_set && (wb_set_slot == SLOT_W'(s))) begin
          wb_done[s] <= 1'b1;
        end

        if (setup_write && (setup_slot == SLOT_W'(s))) begin
          ready[s]      <= 1'b1;
          lap[s]        <= setup_tag[SLOT_W];
          wb_done[s]    <= setup_wb_done;
          status[s]     <= setup_flags;
          input_done[s] <= 1'b0;
        end

        if (retire_hit[s]) begin
          retired[s] <= 1'b1;
        end

        if (done_hit[s]) begin
          input_done[s] <= 1'b1;
        end

        if (freeing[s]) begin
          occupied[s] <= 1'b0;
          ready[s]    <= 1'b0;
          retired[s]  <= 1'b0;
        end

        if (alloc && (alloc_slot == SLOT_W'(s))) begin
          occupied[s] <= 1'b1;
          abort[s]    <= 1'b0;
        end
      end
    end
  end

  // Slots are separate registers, written once at setup, because the read
  // ports select from all of them at once.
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
  // HARQ context view
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_ctx[s]     = param[s].ctx;
      slot_retx[s]    = param[s].harq_retx;
      slot_lost[s]    = param[s].harq_lost;
      slot_pending[s] = occupied[s] && ready[s] && !wb_done[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Slot state and checker view
  // ---------------------------------------------------------------------------

  status_t report[JOB_SLOTS];

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      report[s] = status[s] | (STATUS_W'(abort[s]) << FLAG_ABORTED);
    end
  end

  assign slots.ready   = ready;
  assign slots.lap     = lap;
  assign slots.abort   = abort;
  assign slots.wb_done = wb_done;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_view.param[s]  = param[s];
      slot_view.status[s] = report[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  assign layer_demap_rd.fields = layer_demap_slot(param[layer_demap_rd.slot]);
  assign soft_demap_rd.fields  = soft_demap_slot(param[soft_demap_rd.slot]);
  assign tp_rd.fields          = tp_slot(param[tp_rd.slot]);
  assign descrambler_rd.fields = descrambler_slot(param[descrambler_rd.slot]);
  assign cb_split_rd.fields    = cb_split_slot(param[cb_split_rd.slot]);
  assign rr_rd.fields          = rr_slot(param[rr_rd.slot]);
  assign writeback_rd.fields   = writeback_slot(param[writeback_rd.slot]);
  assign unpack_rd.fields      = unpack_slot(param[unpack_rd.slot]);
  assign pack_rd.fields        = pack_slot(param[pack_rd.slot]);
  assign status_rd.fields      = report[status_rd.slot];

  // One decoder and one CB CRC port per core
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core_rd
    assign ldpc_rd[c].fields = ldpc_slot(param[ldpc_rd[c].slot]);
    assign crc_rd[c].fields  = crc_slot(param[crc_rd[c].slot]);
  end

  // The HARQ prefetch port and the output DMA's front, burst and record
  // ports are registered. The unit gives each the slot that it will read in
  // the next cycle, and a setup write to that slot is passed through, so the
  // fields are those of the table in that cycle.
  job_param_t prefetch_next;
  job_param_t front_next;
  job_param_t burst_next;
  job_param_t record_next;

  assign prefetch_next = (setup_write && (setup_slot == prefetch_rd.slot)) ? setup_param
                       : param[prefetch_rd.slot];
  assign front_next    = (setup_write && (setup_slot == front_rd.slot)) ? setup_param
                       : param[front_rd.slot];
  assign burst_next    = (setup_write && (setup_slot == burst_rd.slot)) ? setup_param
                       : param[burst_rd.slot];
  assign record_next   = (setup_write && (setup_slot == record_rd.slot)) ? setup_param
                       : param[record_rd.slot];

  always_ff @(posedge clk) begin
    prefetch_rd.fields <= prefetch_slot(prefetch_next);
    front_rd.fields    <= out_front_slot(front_next);
    burst_rd.fields    <= out_burst_slot(burst_next);
    record_rd.fields   <= out_record_slot(record_next);
  end

endmodule
