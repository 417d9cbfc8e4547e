// =============================================================================
// alm_job_tb.sv : flat-port test wrapper for job control
// =============================================================================

// The wrapper holds alm_job_ctrl and alm_axi_rd_mux, with the HARQ read
// requester of the mux tied off (it never raises AR and takes any beat of
// ID 1). Every port is sampled on the rising edge of clk.
//
// Ports:
//
//   Port               Dir  Width          Meaning
//   -----------------  ---  -------------  ------------------------------------
//   clk                in   1              clock
//   rst_n              in   1              synchronous reset, active low
//   s_axil_aw*         in   12             AXI4-Lite write address (awaddr,
//                                          awprot, awvalid, awready out)
//   s_axil_w*          in   32             AXI4-Lite write data (wdata, wstrb,
//                                          wvalid, wready out)
//   s_axil_b*          out  2              AXI4-Lite write response (bresp,
//                                          bvalid, bready in)
//   s_axil_ar*         in   12             AXI4-Lite read address (araddr,
//                                          arprot, arvalid, arready out)
//   s_axil_r*          out  32             AXI4-Lite read data (rdata, rresp,
//                                          rvalid, rready in)
//   m_axi_ar*          out  40             AXI4 read address (arid, araddr,
//                                          arlen, arsize, arburst, arcache,
//                                          arprot, arvalid, arready in)
//   m_axi_r*           in   256            AXI4 read data (rid, rdata, rresp,
//                                          rlast, rvalid, rready out)
//   slot_index         in   3              slot shown on slot_param and
//                                          slot_status, combinationally
//   slot_param         out  PARAM_BITS     job_param_t of that slot, packed
//                                          (first field of alm_pkg at the top)
//   slot_status        out  16             status flags of that slot
//   <port>_slot        in   3              slot index of read port <port>_rd,
//                                          for each of the 15 parameter ports
//                                          and the UCI store's uci_map and
//                                          uci_out ports
//   <port>_fields      out  $bits(T)       fields that <port>_rd returns,
//                                          packed as its struct T
//                                          (uci_param_t for the UCI ports)
//   slots_ready        out  8              slot s holds a set-up job
//   slots_lap          out  8              top bit of the job tag in slot s
//   slots_abort        out  8              abort mark of slot s
//   slots_wb_done      out  8              write-back of slot s complete
//   slots_status       out  128            status of slot s at [16s+15:16s]
//   fe_flag_valid      in   1              front-end flag report
//   fe_flag_job        in   4              job tag of the report
//   fe_flag_flags      in   16             flags to OR into the status
//   harq_flag_valid    in   1              HARQ flag report
//   harq_flag_job      in   4              job tag of the report
//   harq_flag_flags    in   16             flags to OR into the status
//   tp_flag_valid      in   1              deprecoder flag report
//   tp_flag_job        in   4              job tag of the report
//   tp_flag_flags      in   16             flags to OR into the status
//   retire_valid       in   1              output DMA retires the oldest job
//   retire_job         in   4              its job tag
//   retire_record_err  in   1              its record write failed
//   done_valid         in   1              layer demapper finished a packet
//   done_job           in   4              its job tag
//   harq_fill_req      in   1              HARQ manager asks for a first fill,
//                                          held with harq_fill_job until
//                                          harq_fill_ack
//   harq_fill_job      in   4              job tag of the fill
//   harq_fill_ack      out  1              fill answered, one cycle
//   harq_fill_as_new   out  1              combine as new data (with ack)
//   harq_fill_lost     out  1              flag HARQ_LOST (with ack)
//   harq_wb_valid      in   1              all write-backs of a job returned
//   harq_wb_job        in   4              job tag of the report
//   harq_wb_failed     in   1              a write-back failed or was skipped
//   irq                out  1              interrupt
//
// PARAM_BITS is $bits(alm_pkg::job_param_t); the field widths depend on P
// only through groups (GROUP_W + 1 bits).
//
// Slot fields beyond the derived parameters of the specification:
//
//   Field            Value
//   ---------------  ----------------------------------------------------------
//   qm               1 for MOD = 0 and 2 * MOD otherwise, as read, also for a
//                    rejected job
//   tp_size          with TP_EN, the index of TP_MRB among the 53 sizes in
//                    ascending order (0 for 1 PRB, 52 for 270); 0 without
//   record_addr      RECORD_ADDR with bits 7:0 cleared
//   llr_clip,        register values when the descriptor's last read beat was
//   ms_offset        taken
//   i_ls             lifting set index 0 to 7 of TS 38.212 table 5.3.2-1
//   tb_crc24         1 when TBS > 3824 (CRC24A), else 0 (CRC16)
//   cb_crc           1 when C > 1 (CB CRC24B), else 0 (CB check by the TB CRC)
//   row_off0, 1      (E0 / Qm) mod ncb_free and (E1 / Qm) mod ncb_free
//   groups           ceil(Zc / 32)
//   cb_stride        CB_STRIDE in bytes, by the stored width of SB_FMT
//   sb_fmt,          SB_FMT and SB_SHIFT as read, also for a rejected job and
//   sb_shift         with SB_SHIFT at 8 bits
//   crc_azc[i][j]    state transition of the CB check CRC over Zc zero bits:
//                    next[i] = XOR over j of crc_azc[i][j] & state[j], state
//                    bit i the coefficient of D^i, one zero bit moving the
//                    state to (state * D) mod g(D); packed bit 24 i + j of the
//                    field. CRC16 fills rows and columns 0 to 15 only.
//   hw_old_valid,    setup class: a retransmission has both set, with hw_old
//   harq_retx        the stored high-water column; new data has hw_old = 0
//   harq_lost        new data by a geometry, RNTI, SB_FMT or compressed
//                    SB_SHIFT mismatch at setup
//
// A rejected job (param_err) keeps its descriptor fields, llr_clip and
// ms_offset, with every derived field zero (C = 0). A written-off descriptor
// (no_record) has desc_index and no_record only. A fill is answered with
// fill_as_new = !harq_retx || !readable and fill_lost = harq_lost ||
// (harq_retx && !readable), where a context is readable when the last job
// filled on it reported harq_wb_valid without harq_wb_failed.
module alm_job_tb
  import alm_pkg::*;
#(
    localparam int ParamBits       = $bits(job_param_t),
    localparam int LayerDemapBits  = $bits(layer_demap_slot_t),
    localparam int SoftDemapBits   = $bits(soft_demap_slot_t),
    localparam int TpBits          = $bits(tp_slot_t),
    localparam int DescramblerBits = $bits(descrambler_slot_t),
    localparam int CbSplitBits     = $bits(cb_split_slot_t),
    localparam int RrBits          = $bits(rr_slot_t),
    localparam int PrefetchBits    = $bits(prefetch_slot_t),
    localparam int WritebackBits   = $bits(writeback_slot_t),
    localparam int LdpcBits        = $bits(ldpc_slot_t),
    localparam int CrcBits         = $bits(crc_slot_t),
    localparam int UnpackBits      = $bits(unpack_slot_t),
    localparam int PackBits        = $bits(pack_slot_t),
    localparam int FrontBits       = $bits(out_front_slot_t),
    localparam int BurstBits       = $bits(out_burst_slot_t),
    localparam int RecordBits      = $bits(out_record_slot_t),
    localparam int UciBits         = $bits(uci_param_t)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // AXI4-Lite slave
    input  logic [       AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [                   2:0] s_axil_awprot,
    input  logic                          s_axil_awvalid,
    output logic                          s_axil_awready,
    input  logic [       AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [                   3:0] s_axil_wstrb,
    input  logic                          s_axil_wvalid,
    output logic                          s_axil_wready,
    output logic [                   1:0] s_axil_bresp,
    output logic                          s_axil_bvalid,
    input  logic                          s_axil_bready,
    input  logic [       AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [                   2:0] s_axil_arprot,
    input  logic                          s_axil_arvalid,
    output logic                          s_axil_arready,
    output logic [       AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                   1:0] s_axil_rresp,
    output logic                          s_axil_rvalid,
    input  logic                          s_axil_rready,
    // AXI4 read master
    output logic [          AXI_ID_W-1:0] m_axi_arid,
    output logic [        AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [         AXI_LEN_W-1:0] m_axi_arlen,
    output logic [                   2:0] m_axi_arsize,
    output logic [                   1:0] m_axi_arburst,
    output logic [                   3:0] m_axi_arcache,
    output logic [                   2:0] m_axi_arprot,
    output logic                          m_axi_arvalid,
    input  logic                          m_axi_arready,
    input  logic [          AXI_ID_W-1:0] m_axi_rid,
    input  logic [        AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                   1:0] m_axi_rresp,
    input  logic                          m_axi_rlast,
    input  logic                          m_axi_rvalid,
    output logic                          m_axi_rready,
    // slot view
    input  logic [            SLOT_W-1:0] slot_index,
    output logic [         ParamBits-1:0] slot_param,
    output logic [          STATUS_W-1:0] slot_status,
    output logic [         JOB_SLOTS-1:0] slots_ready,
    output logic [         JOB_SLOTS-1:0] slots_lap,
    output logic [         JOB_SLOTS-1:0] slots_abort,
    output logic [         JOB_SLOTS-1:0] slots_wb_done,
    output logic [JOB_SLOTS*STATUS_W-1:0] slots_status,
    // read ports, each on its own index
    input  logic [            SLOT_W-1:0] layer_demap_slot,
    input  logic [            SLOT_W-1:0] soft_demap_slot,
    input  logic [            SLOT_W-1:0] tp_slot,
    input  logic [            SLOT_W-1:0] descrambler_slot,
    input  logic [            SLOT_W-1:0] cb_split_slot,
    input  logic [            SLOT_W-1:0] rr_slot,
    input  logic [            SLOT_W-1:0] prefetch_slot,
    input  logic [            SLOT_W-1:0] writeback_slot,
    input  logic [            SLOT_W-1:0] ldpc_slot,
    input  logic [            SLOT_W-1:0] crc_slot,
    input  logic [            SLOT_W-1:0] unpack_slot,
    input  logic [            SLOT_W-1:0] pack_slot,
    input  logic [            SLOT_W-1:0] front_slot,
    input  logic [            SLOT_W-1:0] burst_slot,
    input  logic [            SLOT_W-1:0] record_slot,
    output logic [    LayerDemapBits-1:0] layer_demap_fields,
    output logic [     SoftDemapBits-1:0] soft_demap_fields,
    output logic [            TpBits-1:0] tp_fields,
    output logic [   DescramblerBits-1:0] descrambler_fields,
    output logic [       CbSplitBits-1:0] cb_split_fields,
    output logic [            RrBits-1:0] rr_fields,
    output logic [      PrefetchBits-1:0] prefetch_fields,
    output logic [     WritebackBits-1:0] writeback_fields,
    output logic [          LdpcBits-1:0] ldpc_fields,
    output logic [           CrcBits-1:0] crc_fields,
    output logic [        UnpackBits-1:0] unpack_fields,
    output logic [          PackBits-1:0] pack_fields,
    output logic [         FrontBits-1:0] front_fields,
    output logic [         BurstBits-1:0] burst_fields,
    output logic [        RecordBits-1:0] record_fields,
    // UCI store read ports
    input  logic [            SLOT_W-1:0] uci_map_slot,
    input  logic [            SLOT_W-1:0] uci_out_slot,
    output logic [           UciBits-1:0] uci_map_fields,
    output logic [           UciBits-1:0] uci_out_fields,
    // flag reports
    input  logic                          fe_flag_valid,
    input  logic [             SEQ_W-1:0] fe_flag_job,
    input  logic [          STATUS_W-1:0] fe_flag_flags,
    input  logic                          harq_flag_valid,
    input  logic [             SEQ_W-1:0] harq_flag_job,
    input  logic [          STATUS_W-1:0] harq_flag_flags,
    input  logic                          tp_flag_valid,
    input  logic [             SEQ_W-1:0] tp_flag_job,
    input  logic [          STATUS_W-1:0] tp_flag_flags,
    // retirement
    input  logic                          retire_valid,
    input  logic [             SEQ_W-1:0] retire_job,
    input  logic                          retire_record_err,
    // packet end
    input  logic                          done_valid,
    input  logic [             SEQ_W-1:0] done_job,
    // HARQ manager handshakes
    input  logic                          harq_fill_req,
    input  logic [             SEQ_W-1:0] harq_fill_job,
    output logic                          harq_fill_ack,
    output logic                          harq_fill_as_new,
    output logic                          harq_fill_lost,
    input  logic                          harq_wb_valid,
    input  logic [             SEQ_W-1:0] harq_wb_job,
    input  logic                          harq_wb_failed,
    output logic                          irq
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------

  alm_axi_rd_if desc_rd ();
  alm_axi_rd_if harq_rd ();
  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_slot_rd_if #(.T(layer_demap_slot_t)) layer_demap_rd ();
  alm_slot_rd_if #(.T(soft_demap_slot_t)) soft_demap_rd ();
  alm_slot_rd_if #(.T(tp_slot_t)) tp_rd ();
  alm_slot_rd_if #(.T(descrambler_slot_t)) descrambler_rd ();
  alm_slot_rd_if #(.T(cb_split_slot_t)) cb_split_rd ();
  alm_slot_rd_if #(.T(rr_slot_t)) rr_rd ();
  alm_slot_rd_if #(.T(prefetch_slot_t)) prefetch_rd ();
  alm_slot_rd_if #(.T(writeback_slot_t)) writeback_rd ();
  alm_slot_rd_if #(.T(ldpc_slot_t)) ldpc_rd[DEC_CORES] ();
  alm_slot_rd_if #(.T(crc_slot_t)) crc_rd[DEC_CORES] ();
  alm_slot_rd_if #(.T(unpack_slot_t)) unpack_rd ();
  alm_slot_rd_if #(.T(pack_slot_t)) pack_rd ();
  alm_slot_rd_if #(.T(out_front_slot_t)) front_rd ();
  alm_slot_rd_if #(.T(out_burst_slot_t)) burst_rd ();
  alm_slot_rd_if #(.T(out_record_slot_t)) record_rd ();
  alm_slot_rd_if #(.T(status_t)) status_rd ();
  alm_slot_rd_if #(.T(uci_param_t)) uci_map_rd ();
  alm_slot_rd_if #(.T(uci_param_t)) uci_out_rd ();
  alm_flag_if fe_flag ();
  alm_flag_if harq_flag ();
  alm_flag_if tp_flag ();
  alm_harq_if harq ();
  alm_retire_if retire ();
  alm_packet_done_if packet_done ();

  assign fe_flag.valid     = fe_flag_valid;
  assign fe_flag.job       = fe_flag_job;
  assign fe_flag.flags     = fe_flag_flags;
  assign harq_flag.valid   = harq_flag_valid;
  assign harq_flag.job     = harq_flag_job;
  assign harq_flag.flags   = harq_flag_flags;
  assign tp_flag.valid     = tp_flag_valid;
  assign tp_flag.job       = tp_flag_job;
  assign tp_flag.flags     = tp_flag_flags;
  assign retire.valid      = retire_valid;
  assign retire.job        = retire_job;
  assign retire.record_err = retire_record_err;
  assign packet_done.valid = done_valid;
  assign packet_done.job   = done_job;
  assign harq.fill_req     = harq_fill_req;
  assign harq.fill_job     = harq_fill_job;
  assign harq.wb_valid     = harq_wb_valid;
  assign harq.wb_job       = harq_wb_job;
  assign harq.wb_failed    = harq_wb_failed;
  assign harq_fill_ack     = harq.fill_ack;
  assign harq_fill_as_new  = harq.fill_as_new;
  assign harq_fill_lost    = harq.fill_lost;

  // Idle HARQ read requester
  alm_tb_axi_rd_requester u_harq_rd (
      .ar_valid(1'b0),
      .ar_ready(),
      .ar_addr ('0),
      .ar_len  ('0),
      .r_valid (),
      .r_ready (1'b1),
      .r_data  (),
      .r_resp  (),
      .r_last  (),
      .port    (harq_rd)
  );

  // ---------------------------------------------------------------------------
  // Units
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

  // ---------------------------------------------------------------------------
  // Slot view
  // ---------------------------------------------------------------------------

  // Each parameter port has its own index, and the status port answers slot_status
  assign layer_demap_rd.slot = layer_demap_slot;
  assign soft_demap_rd.slot  = soft_demap_slot;
  assign tp_rd.slot          = tp_slot;
  assign descrambler_rd.slot = descrambler_slot;
  assign cb_split_rd.slot    = cb_split_slot;
  assign rr_rd.slot          = rr_slot;
  assign prefetch_rd.slot    = prefetch_slot;
  assign writeback_rd.slot   = writeback_slot;
  assign unpack_rd.slot      = unpack_slot;
  assign pack_rd.slot        = pack_slot;
  assign front_rd.slot       = front_slot;
  assign burst_rd.slot       = burst_slot;
  assign record_rd.slot      = record_slot;

  assign layer_demap_fields  = layer_demap_rd.fields;
  assign soft_demap_fields   = soft_demap_rd.fields;
  assign tp_fields           = tp_rd.fields;
  assign descrambler_fields  = descrambler_rd.fields;
  assign cb_split_fields     = cb_split_rd.fields;
  assign rr_fields           = rr_rd.fields;
  assign prefetch_fields     = prefetch_rd.fields;
  assign writeback_fields    = writeback_rd.fields;
  assign ldpc_fields         = ldpc_rd[0].fields;
  assign crc_fields          = crc_rd[0].fields;
  assign unpack_fields       = unpack_rd.fields;
  assign pack_fields         = pack_rd.fields;
  assign front_fields        = front_rd.fields;
  assign burst_fields        = burst_rd.fields;
  assign record_fields       = record_rd.fields;

  assign uci_map_rd.slot     = uci_map_slot;
  assign uci_out_rd.slot     = uci_out_slot;
  assign uci_map_fields      = uci_map_rd.fields;
  assign uci_out_fields      = uci_out_rd.fields;

  // Every core's decoder and CB CRC port reads the same slot, and the test
  // checks core 0 against the model, so the others must give the same fields
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core_rd
    assign ldpc_rd[c].slot = ldpc_slot;
    assign crc_rd[c].slot  = crc_slot;

    always @(posedge clk) begin
      if (rst_n === 1'b1) begin
        assert (ldpc_rd[c].fields == ldpc_rd[0].fields)
        else $error("core %0d decoder port differs from core 0", c);
        assert (crc_rd[c].fields == crc_rd[0].fields)
        else $error("core %0d CB CRC port differs from core 0", c);
      end
    end
  end

  assign status_rd.slot      = slot_index;

  assign slot_param          = slot_view.param[slot_index];
  assign slot_status         = status_rd.fields;
  assign slots_ready         = slots.ready;
  assign slots_lap           = slots.lap;
  assign slots_abort         = slots.abort;
  assign slots_wb_done       = slots.wb_done;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slots_status[STATUS_W*s+:STATUS_W] = slot_view.status[s];
    end
  end

endmodule
