// =============================================================================
// alm_job_ctrl.sv : registers, descriptor fetch, job setup and slots
// =============================================================================

module alm_job_ctrl
  import alm_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // AXI4-Lite slave
    input  logic                   [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   [            2:0] s_axil_awprot,
    input  logic                                     s_axil_awvalid,
    output logic                                     s_axil_awready,
    input  logic                   [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic                   [            3:0] s_axil_wstrb,
    input  logic                                     s_axil_wvalid,
    output logic                                     s_axil_wready,
    output logic                   [            1:0] s_axil_bresp,
    output logic                                     s_axil_bvalid,
    input  logic                                     s_axil_bready,
    input  logic                   [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   [            2:0] s_axil_arprot,
    input  logic                                     s_axil_arvalid,
    output logic                                     s_axil_arready,
    output logic                   [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic                   [            1:0] s_axil_rresp,
    output logic                                     s_axil_rvalid,
    input  logic                                     s_axil_rready,
    // units
           alm_axi_rd_if.master                      desc_rd,
           alm_slot_if.owner                         slots,
           alm_slot_view_if.owner                    slot_view,
           alm_slot_rd_if.provider                   layer_demap_rd,
           alm_slot_rd_if.provider                   soft_demap_rd,
           alm_slot_rd_if.provider                   tp_rd,
           alm_slot_rd_if.provider                   descrambler_rd,
           alm_slot_rd_if.provider                   cb_split_rd,
           alm_slot_rd_if.provider                   rr_rd,
           alm_slot_rd_if.provider                   prefetch_rd,
           alm_slot_rd_if.provider                   writeback_rd,
           alm_slot_rd_if.provider                   ldpc_rd       [DEC_CORES],
           alm_slot_rd_if.provider                   crc_rd        [DEC_CORES],
           alm_slot_rd_if.provider                   unpack_rd,
           alm_slot_rd_if.provider                   pack_rd,
           alm_slot_rd_if.provider                   front_rd,
           alm_slot_rd_if.provider                   burst_rd,
           alm_slot_rd_if.provider                   record_rd,
           alm_slot_rd_if.provider                   status_rd,
           alm_slot_rd_if.provider                   uci_map_rd,
           alm_slot_rd_if.provider                   uci_out_rd,
           alm_flag_if.sink                          fe_flag,
           alm_flag_if.sink                          harq_flag,
           alm_flag_if.sink                          tp_flag,
           alm_harq_if.contexts                      harq,
           alm_retire_if.sink                        retire,
           alm_packet_done_if.sink                   packet_done,
    output logic                                     irq
);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic                  enable;
  logic                  resume;
  logic                  skip;
  logic [AXI_ADDR_W-1:7] ring_base;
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
  logic                  halted;
  logic                  reading;
  logic [     SEQ_W-1:0] in_use;
  logic                  desc_error;

  alm_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .enable           (enable),
      .resume           (resume),
      .skip             (skip),
      .ring_base        (ring_base),
      .ring_size        (ring_size),
      .ring_tail        (ring_tail),
      .ring_head        (ring_head),
      .head_load        (head_load),
      .head_value       (head_value),
      .head_locked      (head_locked),
      .llr_clip         (llr_clip),
      .ms_offset        (ms_offset),
      .abort_valid      (abort_valid),
      .abort_index      (abort_index),
      .abort_all        (abort_all),
      .reading          (reading),
      .halted           (halted),
      .in_use           (in_use),
      .desc_error       (desc_error),
      .retire_valid     (retire.valid),
      .retire_record_err(retire.record_err),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------

  logic                     slot_free;
  logic                     alloc;
  logic [             15:0] alloc_index;
  logic                     desc_valid;
  logic                     desc_ready;
  logic [DESC_WORDS*32-1:0] desc_words;
  logic [             15:0] desc_index;
  logic                     desc_skip;
  logic [       CLIP_W-1:0] desc_llr_clip;
  logic [     OFFSET_W-1:0] desc_ms_offset;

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

  // ---------------------------------------------------------------------------
  // Setup and HARQ contexts
  // ---------------------------------------------------------------------------

  logic                        setup_write;
  job_param_t                  setup_param;
  uci_param_t                  setup_uci;
  logic                        classify_valid;
  logic       [     CTX_W-1:0] classify_ctx;
  logic                        classify_new_ctx;
  logic       [          15:0] classify_rnti;
  logic                        classify_ndi;
  logic                        classify_bg2;
  logic       [      ZC_W-1:0] classify_zc;
  logic       [  CB_CNT_W-1:0] classify_c;
  logic       [     NCB_W-1:0] classify_ncb;
  logic       [     COL_W-1:0] classify_hw;
  sb_fmt_t                     classify_sb_fmt;
  logic       [SB_SHIFT_W-1:0] classify_sb_shift;
  logic                        classify_done;
  logic                        classify_retx;
  logic                        classify_lost;
  logic       [     COL_W-1:0] classify_hw_old;
  logic       [     COL_W-1:0] classify_hw_new;

  alm_job_setup u_job_setup (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_valid       (desc_valid),
      .desc_ready       (desc_ready),
      .desc_words       (desc_words),
      .desc_index       (desc_index),
      .desc_skip        (desc_skip),
      .desc_llr_clip    (desc_llr_clip),
      .desc_ms_offset   (desc_ms_offset),
      .classify_valid   (classify_valid),
      .classify_ctx     (classify_ctx),
      .classify_new_ctx (classify_new_ctx),
      .classify_rnti    (classify_rnti),
      .classify_ndi     (classify_ndi),
      .classify_bg2     (classify_bg2),
      .classify_zc      (classify_zc),
      .classify_c       (classify_c),
      .classify_ncb     (classify_ncb),
      .classify_hw      (classify_hw),
      .classify_sb_fmt  (classify_sb_fmt),
      .classify_sb_shift(classify_sb_shift),
      .classify_done    (classify_done),
      .classify_retx    (classify_retx),
      .classify_lost    (classify_lost),
      .classify_hw_old  (classify_hw_old),
      .classify_hw_new  (classify_hw_new),
      .slot_write       (setup_write),
      .slot_param       (setup_param),
      .uci_param        (setup_uci)
  );

  logic [JOB_SLOTS-1:0] slot_pending;
  logic [   SLOT_W-1:0] oldest_slot;
  logic [    CTX_W-1:0] slot_ctx     [JOB_SLOTS];
  logic [JOB_SLOTS-1:0] slot_retx;
  logic [JOB_SLOTS-1:0] slot_lost;
  logic                 wb_set;
  logic [   SLOT_W-1:0] wb_set_slot;

  alm_harq_table u_harq_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .classify_valid   (classify_valid),
      .classify_ctx     (classify_ctx),
      .classify_new_ctx (classify_new_ctx),
      .classify_rnti    (classify_rnti),
      .classify_ndi     (classify_ndi),
      .classify_bg2     (classify_bg2),
      .classify_zc      (classify_zc),
      .classify_c       (classify_c),
      .classify_ncb     (classify_ncb),
      .classify_hw      (classify_hw),
      .classify_sb_fmt  (classify_sb_fmt),
      .classify_sb_shift(classify_sb_shift),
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
  // Slot table and retirement
  // ---------------------------------------------------------------------------

  alm_job_slots u_job_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (alloc),
      .alloc_index   (alloc_index),
      .slot_free     (slot_free),
      .in_use        (in_use),
      .setup_write   (setup_write),
      .setup_param   (setup_param),
      .abort_valid   (abort_valid),
      .abort_index   (abort_index),
      .abort_all     (abort_all),
      .slot_pending  (slot_pending),
      .oldest_slot   (oldest_slot),
      .slot_ctx      (slot_ctx),
      .slot_retx     (slot_retx),
      .slot_lost     (slot_lost),
      .wb_set        (wb_set),
      .wb_set_slot   (wb_set_slot),
      .fe_flag       (fe_flag),
      .harq_flag     (harq_flag),
      .tp_flag       (tp_flag),
      .retire        (retire),
      .packet_done   (packet_done),
      .slots         (slots),
      .slot_view     (slot_view),
      .layer_demap_rd(layer_demap_rd),
      .soft_demap_rd (soft_demap_rd),
      .tp_rd         (tp_rd),
      .descrambler_rd(descrambler_rd),
      .cb_split_rd   (cb_split_rd),
      .rr_rd         (rr_rd),
      .prefetch_rd   (prefetch_rd),
      .writeback_rd  (writeback_rd),
      .ldpc_rd       (ldpc_rd),
      .crc_rd        (crc_rd),
      .unpack_rd     (unpack_rd),
      .pack_rd       (pack_rd),
      .front_rd      (front_rd),
      .burst_rd      (burst_rd),
      .record_rd     (record_rd),
      .status_rd     (status_rd)
  );

  // ---------------------------------------------------------------------------
  // UCI store
  // ---------------------------------------------------------------------------

  alm_uci_store u_uci_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (setup_write),
      .write_param(setup_uci),
      .uci_map_rd (uci_map_rd),
      .uci_out_rd (uci_out_rd)
  );

endmodule
