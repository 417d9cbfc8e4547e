// =============================================================================
// alm_uci_out_tb.sv : flat test wrapper for the UCI writer
// =============================================================================

// Ports of the wrapper, all sampled on the rising edge of clk. The AXI4 master
// uses the usual m_axi_* names, so a memory model can attach by prefix.
//
//   Port              Dir  Width  Use
//   ----------------  ---  -----  -------------------------------------------
//   clk, rst_n        in   1      clock, synchronous active-low reset
//   entry_we          in   1      load the UCI store entry of entry_slot
//   entry_slot        in   3      slot index
//   entry_reject      in   1      reject flag of the entry
//   entry_uci_en      in   1      the job carries UCI
//   entry_uci_addr    in   40     UCI buffer address
//   entry_ack_bytes   in   22     G_ACK
//   entry_csi1_bytes  in   22     G_CSI1
//   entry_csi2_bytes  in   22     G_CSI2
//   slot_ready        in   8      per-slot ready level
//   slot_lap          in   8      per-slot lap bit (tag bit 3)
//   slot_abort        in   8      per-slot abort level
//   in_valid          in   1      UCI beat valid
//   in_ready          out  1      UCI beat taken
//   in_job            in   4      job tag
//   in_cls            in   2      1 = HARQ-ACK, 2 = CSI part 1, 3 = CSI part 2
//   in_punct          in   1      LLRs to HARQ-ACK, as many zeros to in_cls
//   in_count          in   5      LLRs in lanes 0 to in_count - 1
//   in_llr            in   128    LLR k in bits 8k+7:8k
//   done_valid        out  1      job report valid
//   done_ready        in   1      job report taken
//   done_job          out  4      job tag, in tag order
//   done_wr_err       out  1      a UCI write of the job returned an error
//   fill_aw_valid     in   1      filler burst request on the HARQ port (ID 2)
//   fill_aw_ready     out  1      filler request granted
//   fill_aw_addr      in   40     filler burst address
//   fill_aw_len       in   8      filler beats minus one
//   fill_w_valid      in   1      filler write data valid
//   fill_w_ready      out  1      filler write data taken
//   fill_w_last       in   1      last beat of the filler burst
//   uci_request       out  1      the writer's request to the write sharing
//   uci_grant         out  1      the write sharing grants that request
//   uci_aw_addr       out  40     address of that request
//   uci_aw_len        out  8      beats of that request minus one
//   uci_w_valid       out  1      the writer's write data valid
//   uci_w_ready       out  1      the write sharing takes that beat
//   uci_w_last        out  1      last beat of the writer's burst
//   m_axi_aw*, w*, b* out/in      AXI4 write channels of the write sharing
//
// The writer reaches the port through the write sharing, so its requests wait
// for the sharing's queue as in the block. The filler writes zeros with full
// strobes and its responses are taken at once. Every other field of the store
// entry reads as zero.
module alm_uci_out_tb
  import alm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // UCI store
    input  logic                              entry_we,
    input  logic [     SLOT_W-1:0]            entry_slot,
    input  logic                              entry_reject,
    input  logic                              entry_uci_en,
    input  logic [ AXI_ADDR_W-1:0]            entry_uci_addr,
    input  logic [UCI_BYTES_W-1:0]            entry_ack_bytes,
    input  logic [UCI_BYTES_W-1:0]            entry_csi1_bytes,
    input  logic [UCI_BYTES_W-1:0]            entry_csi2_bytes,
    input  logic [  JOB_SLOTS-1:0]            slot_ready,
    input  logic [  JOB_SLOTS-1:0]            slot_lap,
    input  logic [  JOB_SLOTS-1:0]            slot_abort,
    // UCI beats
    input  logic                              in_valid,
    output logic                              in_ready,
    input  logic [      SEQ_W-1:0]            in_job,
    input  logic [            1:0]            in_cls,
    input  logic                              in_punct,
    input  logic [   FE_CNT_W-1:0]            in_count,
    input  logic [    FE_LLRS-1:0][LLR_W-1:0] in_llr,
    // filler requester
    input  logic                              fill_aw_valid,
    output logic                              fill_aw_ready,
    input  logic [ AXI_ADDR_W-1:0]            fill_aw_addr,
    input  logic [  AXI_LEN_W-1:0]            fill_aw_len,
    input  logic                              fill_w_valid,
    output logic                              fill_w_ready,
    input  logic                              fill_w_last,
    output logic                              uci_request,
    output logic                              uci_grant,
    output logic [ AXI_ADDR_W-1:0]            uci_aw_addr,
    output logic [  AXI_LEN_W-1:0]            uci_aw_len,
    output logic                              uci_w_valid,
    output logic                              uci_w_ready,
    output logic                              uci_w_last,
    // job reports
    output logic                              done_valid,
    input  logic                              done_ready,
    output logic [      SEQ_W-1:0]            done_job,
    output logic                              done_wr_err,
    // AXI4 write master
    output logic [   AXI_ID_W-1:0]            m_axi_awid,
    output logic [ AXI_ADDR_W-1:0]            m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0]            m_axi_awlen,
    output logic [            2:0]            m_axi_awsize,
    output logic [            1:0]            m_axi_awburst,
    output logic [            3:0]            m_axi_awcache,
    output logic [            2:0]            m_axi_awprot,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic [ AXI_DATA_W-1:0]            m_axi_wdata,
    output logic [ AXI_STRB_W-1:0]            m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic [   AXI_ID_W-1:0]            m_axi_bid,
    input  logic [            1:0]            m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready
);

  // ===========================================================================
  // UCI store and slot levels
  // ===========================================================================

  alm_slot_if slots ();
  alm_slot_rd_if #(.T(uci_param_t)) uci_rd ();

  uci_param_t entry_table[JOB_SLOTS];
  uci_param_t entry_in;

  always_comb begin
    entry_in            = '0;
    entry_in.reject     = entry_reject;
    entry_in.uci_en     = entry_uci_en;
    entry_in.uci_addr   = entry_uci_addr;
    entry_in.ack_bytes  = entry_ack_bytes;
    entry_in.csi1_bytes = entry_csi1_bytes;
    entry_in.csi2_bytes = entry_csi2_bytes;
  end

  always_ff @(posedge clk) begin
    if (entry_we) begin
      entry_table[entry_slot] <= entry_in;
    end
  end

  assign uci_rd.fields = entry_table[uci_rd.slot];

  assign slots.ready   = slot_ready;
  assign slots.lap     = slot_lap;
  assign slots.abort   = slot_abort;
  assign slots.wb_done = '0;

  // ===========================================================================
  // Streams
  // ===========================================================================

  alm_stream_if #(
      .T(uci_beat_t)
  ) uci_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  alm_stream_if #(
      .T(uci_done_t)
  ) done_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign uci_in.valid      = in_valid;
  assign in_ready          = uci_in.ready;
  assign uci_in.data.job   = in_job;
  assign uci_in.data.cls   = uci_class_t'(in_cls);
  assign uci_in.data.punct = in_punct;
  assign uci_in.data.count = in_count;
  assign uci_in.data.llr   = in_llr;

  assign done_valid        = done_out.valid;
  assign done_out.ready    = done_ready;
  assign done_job          = done_out.data.job;
  assign done_wr_err       = done_out.data.wr_err;

  // ===========================================================================
  // AXI4 write master
  // ===========================================================================

  alm_axi_wr_if uci_wr ();
  alm_axi_wr_if fill_wr ();
  alm_axi_wr_if idle_wr ();

  assign fill_wr.aw_valid = fill_aw_valid;
  assign fill_wr.aw_addr  = fill_aw_addr;
  assign fill_wr.aw_len   = fill_aw_len;
  assign fill_wr.w_valid  = fill_w_valid;
  assign fill_wr.w_data   = '0;
  assign fill_wr.w_strb   = '1;
  assign fill_wr.w_last   = fill_w_last;
  assign fill_wr.b_ready  = 1'b1;
  assign fill_aw_ready    = fill_wr.aw_ready;
  assign fill_w_ready     = fill_wr.w_ready;
  assign uci_request      = uci_wr.aw_valid;
  assign uci_grant        = uci_wr.aw_ready;
  assign uci_aw_addr      = uci_wr.aw_addr;
  assign uci_aw_len       = uci_wr.aw_len;
  assign uci_w_valid      = uci_wr.w_valid;
  assign uci_w_ready      = uci_wr.w_ready;
  assign uci_w_last       = uci_wr.w_last;

  assign idle_wr.aw_valid = 1'b0;
  assign idle_wr.aw_addr  = '0;
  assign idle_wr.aw_len   = '0;
  assign idle_wr.w_valid  = 1'b0;
  assign idle_wr.w_data   = '0;
  assign idle_wr.w_strb   = '0;
  assign idle_wr.w_last   = 1'b0;
  assign idle_wr.b_ready  = 1'b1;

  alm_axi_wr_mux u_axi_wr_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .harq         (fill_wr),
      .out          (idle_wr),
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

  // ===========================================================================
  // Unit
  // ===========================================================================

  alm_uci_out u_uci_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .slots   (slots),
      .uci_rd  (uci_rd),
      .uci_in  (uci_in),
      .uci_wr  (uci_wr),
      .done_out(done_out)
  );

endmodule
