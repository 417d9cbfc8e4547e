// =============================================================================
// alm_top.sv : Almondsbury-PUSCH decoder top level
// =============================================================================

module alm_top
  import alm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,

    // -------------------------------------------------------------------------
    // AXI4-Lite register slave
    // -------------------------------------------------------------------------
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [2:0]             s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [3:0]             s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [1:0]             s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [2:0]             s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0]             s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // -------------------------------------------------------------------------
    // AXI4 memory master
    // -------------------------------------------------------------------------
    output logic [AXI_ID_W-1:0]    m_axi_awid,
    output logic [AXI_ADDR_W-1:0]  m_axi_awaddr,
    output logic [AXI_LEN_W-1:0]   m_axi_awlen,
    output logic [2:0]             m_axi_awsize,
    output logic [1:0]             m_axi_awburst,
    output logic [3:0]             m_axi_awcache,
    output logic [2:0]             m_axi_awprot,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [AXI_DATA_W-1:0]  m_axi_wdata,
    output logic [AXI_STRB_W-1:0]  m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [AXI_ID_W-1:0]    m_axi_bid,
    input  logic [1:0]             m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    output logic [AXI_ID_W-1:0]    m_axi_arid,
    output logic [AXI_ADDR_W-1:0]  m_axi_araddr,
    output logic [AXI_LEN_W-1:0]   m_axi_arlen,
    output logic [2:0]             m_axi_arsize,
    output logic [1:0]             m_axi_arburst,
    output logic [3:0]             m_axi_arcache,
    output logic [2:0]             m_axi_arprot,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    input  logic [AXI_ID_W-1:0]    m_axi_rid,
    input  logic [AXI_DATA_W-1:0]  m_axi_rdata,
    input  logic [1:0]             m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,

    // -------------------------------------------------------------------------
    // AXI4-Stream resource elements
    // -------------------------------------------------------------------------
    input  logic [AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [AXIS_USER_W-1:0] s_axis_tuser,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    output logic                   irq
);

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------

  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_flag_if fe_flag ();
  alm_flag_if harq_flag ();
  alm_flag_if tp_flag ();
  alm_harq_if harq ();
  alm_retire_if retire ();
  alm_packet_done_if packet_done ();
  alm_axi_rd_if desc_rd ();
  alm_axi_rd_if harq_rd ();
  alm_axi_wr_if harq_wr ();
  alm_axi_wr_if out_wr ();
  alm_axi_wr_if uci_wr ();
  alm_cbb_col_if dec_col ();

  alm_stream_if #(.T(sym_beat_t)) sym (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(sym_beat_t)) sym_deprecoded (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(llr_beat_t)) llr_demapped (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(uci_tag_t)) uci_tag (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(llr_tag_beat_t)) llr_tagged (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(llr_beat_t)) llr_descrambled (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(uci_beat_t)) uci_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(uci_done_t)) uci_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(cb_beat_t)) cb_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(cb_token_t)) dec_token (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(dec_order_t)) order (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(payload_beat_t)) payload (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(.T(cb_status_t)) cb_status (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Job-slot table read ports
  alm_slot_rd_if #(.T(layer_demap_slot_t)) layer_demap_rd ();
  alm_slot_rd_if #(.T(soft_demap_slot_t))  soft_demap_rd ();
  alm_slot_rd_if #(.T(tp_slot_t))          tp_rd ();
  alm_slot_rd_if #(.T(descrambler_slot_t)) descrambler_rd ();
  alm_slot_rd_if #(.T(cb_split_slot_t))    cb_split_rd ();
  alm_slot_rd_if #(.T(rr_slot_t))          rr_rd ();
  alm_slot_rd_if #(.T(prefetch_slot_t))    prefetch_rd ();
  alm_slot_rd_if #(.T(writeback_slot_t))   writeback_rd ();
  alm_slot_rd_if #(.T(unpack_slot_t))      unpack_rd ();
  alm_slot_rd_if #(.T(pack_slot_t))        pack_rd ();
  alm_slot_rd_if #(.T(out_front_slot_t))   front_rd ();
  alm_slot_rd_if #(.T(out_burst_slot_t))   burst_rd ();
  alm_slot_rd_if #(.T(out_record_slot_t))  record_rd ();
  alm_slot_rd_if #(.T(status_t))           status_rd ();

  // Decoder cores: token, copy port, readout and slot reads of each
  alm_stream_if #(.T(cb_token_t)) core_token[DEC_CORES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_cbb_col_if core_col[DEC_CORES] ();
  alm_readout_if readout[DEC_CORES] ();
  alm_slot_rd_if #(.T(ldpc_slot_t)) ldpc_rd[DEC_CORES] ();
  alm_slot_rd_if #(.T(crc_slot_t)) crc_rd[DEC_CORES] ();

  // UCI store read ports
  alm_slot_rd_if #(.T(uci_param_t))        uci_map_rd ();
  alm_slot_rd_if #(.T(uci_param_t))        uci_out_rd ();

  // ---------------------------------------------------------------------------
  // Job control and AXI sharing
  // ---------------------------------------------------------------------------

  alm_job_ctrl u_job_ctrl (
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
      .desc_rd       (desc_rd),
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
      .status_rd     (status_rd),
      .uci_map_rd    (uci_map_rd),
      .uci_out_rd    (uci_out_rd),
      .fe_flag       (fe_flag),
      .harq_flag     (harq_flag),
      .tp_flag       (tp_flag),
      .harq          (harq),
      .retire        (retire),
      .packet_done   (packet_done),
      .irq           (irq)
  );

  alm_axi_rd_mux u_axi_rd_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc         (desc_rd),
      .harq         (harq_rd),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  alm_axi_wr_mux u_axi_wr_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .harq         (harq_wr),
      .out          (out_wr),
      .uci          (uci_wr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------

  alm_layer_demap u_layer_demap (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .slots        (slots),
      .slot_rd      (layer_demap_rd),
      .slot_view    (slot_view),
      .flag         (fe_flag),
      .packet_done  (packet_done),
      .sym_out      (sym)
  );

  alm_tp_deprecode u_tp_deprecode (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_rd  (tp_rd),
      .slot_view(slot_view),
      .sym_in   (sym),
      .sym_out  (sym_deprecoded),
      .flag     (tp_flag)
  );

  alm_soft_demap u_soft_demap (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_rd  (soft_demap_rd),
      .slot_view(slot_view),
      .sym_in   (sym_deprecoded),
      .llr_out  (llr_demapped)
  );

  alm_uci_map u_uci_map (
      .clk    (clk),
      .rst_n  (rst_n),
      .slots  (slots),
      .uci_rd (uci_map_rd),
      .tag_out(uci_tag)
  );

  alm_descrambler u_descrambler (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .slot_rd  (descrambler_rd),
      .slot_view(slot_view),
      .llr_in   (llr_demapped),
      .tag_in   (uci_tag),
      .llr_out  (llr_tagged)
  );

  alm_uci_demux u_uci_demux (
      .clk    (clk),
      .rst_n  (rst_n),
      .llr_in (llr_tagged),
      .sch_out(llr_descrambled),
      .uci_out(uci_llr)
  );

  alm_cb_split u_cb_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .slot_rd  (cb_split_rd),
      .slot_view(slot_view),
      .llr_in   (llr_descrambled),
      .cb_out   (cb_llr)
  );

  // ---------------------------------------------------------------------------
  // Rate recovery, CB buffers and HARQ
  // ---------------------------------------------------------------------------

  alm_rr u_rr (
      .clk         (clk),
      .rst_n       (rst_n),
      .slots       (slots),
      .rr_rd       (rr_rd),
      .prefetch_rd (prefetch_rd),
      .writeback_rd(writeback_rd),
      .cb_in       (cb_llr),
      .harq        (harq),
      .flag        (harq_flag),
      .harq_rd     (harq_rd),
      .harq_wr     (harq_wr),
      .dec_token   (dec_token),
      .dec_col     (dec_col)
  );

  // ---------------------------------------------------------------------------
  // LDPC decoder cores
  // ---------------------------------------------------------------------------

  alm_dec_dispatch u_dec_dispatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .dec_token (dec_token),
      .dec_col   (dec_col),
      .core_token(core_token),
      .core_col  (core_col),
      .order     (order)
  );

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    alm_ldpc #(
        .DEC_COL_LATENCY(CORE_COL_LATENCY)
    ) u_ldpc (
        .clk      (clk),
        .rst_n    (rst_n),
        .slots    (slots),
        .slot_rd  (ldpc_rd[c]),
        .dec_token(core_token[c]),
        .dec_col  (core_col[c]),
        .readout  (readout[c])
    );
  end

  // ---------------------------------------------------------------------------
  // CRC, desegmentation and output
  // ---------------------------------------------------------------------------

  alm_crc_deseg u_crc_deseg (
      .clk      (clk),
      .rst_n    (rst_n),
      .crc_rd   (crc_rd),
      .unpack_rd(unpack_rd),
      .pack_rd  (pack_rd),
      .slot_view(slot_view),
      .readout  (readout),
      .order    (order),
      .payload  (payload),
      .cb_status(cb_status)
  );

  alm_uci_out u_uci_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .slots   (slots),
      .uci_rd  (uci_out_rd),
      .uci_in  (uci_llr),
      .uci_wr  (uci_wr),
      .done_out(uci_done)
  );

  alm_out_dma u_out_dma (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .front_rd (front_rd),
      .burst_rd (burst_rd),
      .record_rd(record_rd),
      .status_rd(status_rd),
      .slot_view(slot_view),
      .payload  (payload),
      .cb_status(cb_status),
      .uci_done (uci_done),
      .out_wr   (out_wr),
      .retire   (retire)
  );

endmodule
