// =============================================================================
// alm_job_ctrl_sva.sv : HARQ order, handshake and register port checks
// =============================================================================

module alm_job_ctrl_sva
  import alm_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    // register port
    input logic                         s_axil_awready,
    input logic                         s_axil_wready,
    input logic                         s_axil_bvalid,
    input logic                         s_axil_bready,
    input logic                         s_axil_arready,
    input logic                         s_axil_rvalid,
    input logic                         s_axil_rready,
    input logic       [AXIL_DATA_W-1:0] s_axil_rdata,
    // slot table
    input logic       [     SLOT_W-1:0] oldest_slot,
    input logic       [  JOB_SLOTS-1:0] ready,
    input logic       [  JOB_SLOTS-1:0] lap,
    input logic       [  JOB_SLOTS-1:0] wb_done,
    input logic       [      CTX_W-1:0] slot_ctx       [JOB_SLOTS],
    input job_param_t                   param          [JOB_SLOTS],
    input logic                         alloc,
    input logic                         setup_write,
    // HARQ manager
    input logic                         fill_req,
    input job_tag_t                     fill_job,
    input logic                         fill_ack,
    input logic                         wb_valid,
    input job_tag_t                     wb_job,
    // descriptor reads
    input logic                         desc_ar_valid,
    input logic                         desc_ar_ready,
    input logic       [ AXI_ADDR_W-1:0] desc_ar_addr,
    input logic       [  AXI_LEN_W-1:0] desc_ar_len,
    input logic                         desc_valid,
    // UCI store
    input logic       [     SLOT_W-1:0] uci_write_slot,
    input uci_param_t                   uci_entry      [JOB_SLOTS]
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  function automatic logic has_cbs(job_tag_t tag);
    return param[tag_slot(tag)].c != '0;
  endfunction

  function automatic logic write_back_owed(job_tag_t tag);
    return live(tag) && has_cbs(tag) && !wb_done[tag_slot(tag)];
  endfunction

  function automatic logic live(job_tag_t tag);
    return tag_live(tag, ready, lap);
  endfunction

  function automatic logic [SLOT_W-1:0] age(logic [SLOT_W-1:0] slot);
    return slot - oldest_slot;
  endfunction

  // An earlier job on the same context that still owes write-back responses.
  // A ready slot is occupied, which the slot table checker asserts.
  function automatic logic earlier_pending(job_tag_t tag);
    logic found;
    found = 1'b0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (ready[s] && !wb_done[s] && (age(
              SLOT_W'(s)
          ) < age(
              tag_slot(tag)
          )) && (slot_ctx[s] == slot_ctx[tag_slot(
              tag
          )])) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Results are formed as signals so that the assertions see sampled values
  logic fill_live;
  logic fill_earlier_pending;
  logic wb_owed;

  assign fill_live            = live(fill_job) && has_cbs(fill_job);
  assign fill_earlier_pending = earlier_pending(fill_job);
  assign wb_owed              = write_back_owed(wb_job);

  // ---------------------------------------------------------------------------
  // HARQ fills and write-backs
  // ---------------------------------------------------------------------------

  a_fill_live :
  assert property (fill_req |-> fill_live);

  a_fill_held :
  assert property (fill_req && !fill_ack |=> fill_req && $stable(fill_job));

  a_fill_ack_requested :
  assert property (fill_ack |-> fill_req);

  a_fill_after_earlier_write_back :
  assert property (fill_ack |-> !fill_earlier_pending);

  a_write_back_once :
  assert property (wb_valid |-> wb_owed);

  // ---------------------------------------------------------------------------
  // Descriptor reads
  // ---------------------------------------------------------------------------

  a_desc_request_stable :
  assert property (desc_ar_valid && !desc_ar_ready |=> desc_ar_valid && $stable(
      {desc_ar_addr, desc_ar_len}
  ));

  a_desc_four_beats :
  assert property (desc_ar_valid |-> desc_ar_len == AXI_LEN_W'(DESC_BEATS - 1)
                   && desc_ar_addr[6:0] == '0);

  a_alloc_into_empty_stage :
  assert property (alloc |-> !desc_valid);

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------

  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));

  a_reset_quiet :
  assert property (disable iff (1'b0) reset_settled
                   |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_reset_clears :
  assert property (disable iff (1'b0) clock_low && !rst_n |=> !s_axil_bvalid && !s_axil_rvalid
                   && !desc_ar_valid);

  a_ready_after_reset :
  assert property (disable iff (1'b0) $rose(
      rst_n
  ) ##1 rst_n |-> s_axil_awready && s_axil_wready && s_axil_arready);

  // ===========================================================================
  // HARQ fill wait against write-back reports (also proven formally)
  // ===========================================================================

  job_tag_t             setup_count;
  logic [JOB_SLOTS-1:0] wb_returned;
  logic                 fill_owing;

  // Jobs are set up in tag order, so a count of setups gives the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_count <= '0;
      wb_returned <= '0;
    end else begin
      if (setup_write) begin
        setup_count                       <= tag_next(setup_count);
        wb_returned[tag_slot(setup_count)] <= 1'b0;
      end
      if (wb_valid) begin
        wb_returned[tag_slot(wb_job)] <= 1'b1;
      end
    end
  end

  always_comb begin
    fill_owing = 1'b0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (ready[s] && (param[s].c != '0) && !wb_returned[s]
          && (slot_ctx[s] == slot_ctx[tag_slot(fill_job)])
          && (age(SLOT_W'(s)) < age(tag_slot(fill_job)))) begin
        fill_owing = 1'b1;
      end
    end
  end

  a_fill_waits_for_reports : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                              fill_ack |-> !fill_owing);

  // ===========================================================================
  // UCI store against the slot table
  // ===========================================================================

  // A unit may read any slot of the store, ready or not, but setup must
  // never overwrite a slot that holds a live job.
  logic [JOB_SLOTS-1:0] uci_agrees;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      uci_agrees[s] = !ready[s]
          || ((uci_entry[s].reject == (param[s].param_err || param[s].no_record))
              && (uci_entry[s].n_re == param[s].n_re)
              && (uci_entry[s].layers_minus_1 == param[s].layers_minus_1)
              && (uci_entry[s].qm == param[s].qm));
    end
  end

  a_uci_write_free_slot : assert property (setup_write |-> !ready[uci_write_slot]);
  a_uci_write_table_slot : assert property (setup_write |-> uci_write_slot == tag_slot(setup_count));
  a_uci_entry_matches : assert property (uci_agrees == '1);

endmodule
