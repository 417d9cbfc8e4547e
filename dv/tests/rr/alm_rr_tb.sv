// =============================================================================
// alm_rr_tb.sv : flat-port wrapper of alm_rr for the cocotb tests
// =============================================================================

// The testbench stands in for job control, the CB splitter, the AXI memory and
// the decoder. Ports are listed in the following table. Directions are seen
// from the wrapper. W is P * LLR_W, PW is $bits(job_param_t).
//
//   Port                 Dir  Width    Description
//   clk                  in   1        clock
//   rst_n                in   1        synchronous reset, active low
//
//   Slot table
//   slot_ready           in   8        slot holds a set-up job, per slot
//   slot_lap             in   8        lap bit (job tag bit 3), per slot
//   slot_abort           in   8        abort mark, per slot
//   param_we             in   1        write param_data into slot param_slot
//   param_slot           in   3        slot index
//   param_data           in   PW       packed job_param_t (declaration order,
//                                      desc_index in the top bits)
//
//   CB beats (cb_beat_t fields)
//   cb_valid             in   1        beat valid
//   cb_ready             out  1        beat taken
//   cb_job               in   4        job tag
//   cb_cb                in   8        CB index in the job
//   cb_symbols           in   2        symbols in the beat (1 or 2 = layers)
//   cb_symbol_index      in   20       index j of the first symbol in the CB
//   cb_llr               in   128      16 LLRs, lane n in bits 8n+7:8n;
//                                      LLR k of symbol s in lane s*Qm + k
//   cb_first             in   1        first beat of the CB
//   cb_last              in   1        last beat of the CB
//   cb_skip              in   1        CB skipped
//
//   HARQ context table
//   harq_fill_req        out  1        class request before a job's first CB
//   harq_fill_job        out  4        job tag of the request
//   harq_fill_ack        in   1        one-cycle answer to the request
//   harq_fill_as_new     in   1        combine the job as new data
//   harq_fill_lost       in   1        retransmission lost its context
//   harq_wb_valid        out  1        job's write-back finished (pulse)
//   harq_wb_job          out  4        job tag
//   harq_wb_failed       out  1        write-back error or skipped CB
//
//   Flags
//   flag_valid           out  1        flags for one job (pulse)
//   flag_job             out  4        job tag
//   flag_flags           out  16       record status bits to set
//
//   AXI4 master (m_axi_*), read ID 1, write ID 2
//   m_axi_ar*            out           arid, araddr (40), arlen, arsize,
//                                      arburst, arcache, arprot, arvalid;
//                                      arready in
//   m_axi_r*             in            rid, rdata (256), rresp, rlast,
//                                      rvalid; rready out
//   m_axi_aw*            out           awid, awaddr (40), awlen, awsize,
//                                      awburst, awcache, awprot, awvalid;
//                                      awready in
//   m_axi_w*             out           wdata (256), wstrb, wlast, wvalid;
//                                      wready in
//   m_axi_b*             in            bid, bresp, bvalid; bready out
//
//   Decoder tokens (cb_token_t fields)
//   dec_token_valid      out  1        a CB buffer is ready to drain
//   dec_token_ready      in   1        token taken
//   dec_token_job        out  4        job tag
//   dec_token_cb         out  8        CB index
//   dec_token_buffer     out  2        buffer to read
//   dec_token_skip       out  1        CB skipped, release at once
//   dec_token_last_cb    out  1        last CB of the job
//
//   Decoder column reads
//   dec_col_req          in   1        read one column
//   dec_col_buffer       in   2        buffer
//   dec_col_column       in   7        column, 2 to 67
//   dec_col_rsp_valid    out  1        three cycles after dec_col_req
//   dec_col_rsp_llr      out  W        lane n in bits 8n+7:8n, saturated
//   dec_release_valid    in   1        decoder is done with a buffer
//   dec_release_buffer   in   2        that buffer

module alm_rr_tb
  import alm_pkg::*;
#(
    localparam int ParamWidth = $bits(job_param_t)
) (
    input logic clk,
    input logic rst_n,

    // slot table
    input logic [ JOB_SLOTS-1:0] slot_ready,
    input logic [ JOB_SLOTS-1:0] slot_lap,
    input logic [ JOB_SLOTS-1:0] slot_abort,
    input logic                  param_we,
    input logic [    SLOT_W-1:0] param_slot,
    input logic [ParamWidth-1:0] param_data,

    // CB beats
    input  logic                     cb_valid,
    output logic                     cb_ready,
    input  logic [        SEQ_W-1:0] cb_job,
    input  logic [         CB_W-1:0] cb_cb,
    input  logic [              1:0] cb_symbols,
    input  logic [          E_W-1:0] cb_symbol_index,
    input  logic [FE_LLRS*LLR_W-1:0] cb_llr,
    input  logic                     cb_first,
    input  logic                     cb_last,
    input  logic                     cb_skip,

    // HARQ context table
    output logic             harq_fill_req,
    output logic [SEQ_W-1:0] harq_fill_job,
    input  logic             harq_fill_ack,
    input  logic             harq_fill_as_new,
    input  logic             harq_fill_lost,
    output logic             harq_wb_valid,
    output logic [SEQ_W-1:0] harq_wb_job,
    output logic             harq_wb_failed,

    // flags
    output logic                flag_valid,
    output logic [   SEQ_W-1:0] flag_job,
    output logic [STATUS_W-1:0] flag_flags,

    // AXI4 read
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // AXI4 write
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    // decoder tokens
    output logic             dec_token_valid,
    input  logic             dec_token_ready,
    output logic [SEQ_W-1:0] dec_token_job,
    output logic [ CB_W-1:0] dec_token_cb,
    output logic [BUF_W-1:0] dec_token_buffer,
    output logic             dec_token_skip,
    output logic             dec_token_last_cb,

    // decoder column reads
    input  logic               dec_col_req,
    input  logic [  BUF_W-1:0] dec_col_buffer,
    input  logic [  COL_W-1:0] dec_col_column,
    output logic               dec_col_rsp_valid,
    output logic [P*LLR_W-1:0] dec_col_rsp_llr,
    input  logic               dec_release_valid,
    input  logic [  BUF_W-1:0] dec_release_buffer
);

  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_slot_rd_if #(.T(rr_slot_t)) rr_rd ();
  alm_slot_rd_if #(.T(prefetch_slot_t)) prefetch_rd ();
  alm_slot_rd_if #(.T(writeback_slot_t)) writeback_rd ();
  alm_harq_if harq ();
  alm_flag_if flag ();
  alm_axi_rd_if harq_rd ();
  alm_axi_wr_if harq_wr ();
  alm_cbb_col_if dec_col ();

  alm_stream_if #(
      .T(cb_beat_t)
  ) cb_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(cb_token_t)
  ) dec_token (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  alm_tb_slot_table #(
      .STATUS(1'b0)
  ) u_slot_table (
      .clk        (clk),
      .param_we   (param_we),
      .param_slot (param_slot),
      .param_data (param_data),
      .status_we  (1'b0),
      .status_slot('0),
      .status_data('0),
      .ready      (slot_ready),
      .lap        (slot_lap),
      .abort      (slot_abort),
      .wb_done    ('0),
      .slots      (slots),
      .slot_view  (slot_view)
  );

  // Read ports answered from the table
  assign rr_rd.fields            = rr_slot(slot_view.param[rr_rd.slot]);
  assign prefetch_rd.fields      = prefetch_slot(slot_view.param[prefetch_rd.slot]);
  assign writeback_rd.fields     = writeback_slot(slot_view.param[writeback_rd.slot]);

  // ---------------------------------------------------------------------------
  // Streams and handshakes
  // ---------------------------------------------------------------------------

  assign cb_in.valid             = cb_valid;
  assign cb_ready                = cb_in.ready;
  assign cb_in.data.job          = cb_job;
  assign cb_in.data.cb           = cb_cb;
  assign cb_in.data.symbols      = cb_symbols;
  assign cb_in.data.symbol_index = cb_symbol_index;
  assign cb_in.data.llr          = cb_llr;
  assign cb_in.data.first        = cb_first;
  assign cb_in.data.last         = cb_last;
  assign cb_in.data.skip         = cb_skip;

  assign harq_fill_req           = harq.fill_req;
  assign harq_fill_job           = harq.fill_job;
  assign harq.fill_ack           = harq_fill_ack;
  assign harq.fill_as_new        = harq_fill_as_new;
  assign harq.fill_lost          = harq_fill_lost;
  assign harq_wb_valid           = harq.wb_valid;
  assign harq_wb_job             = harq.wb_job;
  assign harq_wb_failed          = harq.wb_failed;

  assign flag_valid              = flag.valid;
  assign flag_job                = flag.job;
  assign flag_flags              = flag.flags;

  assign dec_token_valid         = dec_token.valid;
  assign dec_token.ready         = dec_token_ready;
  assign dec_token_job           = dec_token.data.job;
  assign dec_token_cb            = dec_token.data.cb;
  assign dec_token_buffer        = dec_token.data.buffer;
  assign dec_token_skip          = dec_token.data.skip;
  assign dec_token_last_cb       = dec_token.data.last_cb;

  assign dec_col.req             = dec_col_req;
  assign dec_col.req_buffer      = dec_col_buffer;
  assign dec_col.req_column      = dec_col_column;
  assign dec_col_rsp_valid       = dec_col.rsp_valid;
  assign dec_col_rsp_llr         = dec_col.rsp_llr;
  assign dec_col.release_valid   = dec_release_valid;
  assign dec_col.release_buffer  = dec_release_buffer;

  // ---------------------------------------------------------------------------
  // AXI4 master
  // ---------------------------------------------------------------------------

  alm_tb_axi_rd_port #(
      .ID(ID_HARQ_RD)
  ) u_axi_rd_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .requester    (harq_rd),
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

  alm_tb_axi_wr_port #(
      .ID(ID_HARQ_WR)
  ) u_axi_wr_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .requester    (harq_wr),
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
  // Unit
  // ---------------------------------------------------------------------------

  alm_rr u_rr (
      .clk         (clk),
      .rst_n       (rst_n),
      .slots       (slots),
      .rr_rd       (rr_rd),
      .prefetch_rd (prefetch_rd),
      .writeback_rd(writeback_rd),
      .cb_in       (cb_in),
      .harq        (harq),
      .flag        (flag),
      .harq_rd     (harq_rd),
      .harq_wr     (harq_wr),
      .dec_token   (dec_token),
      .dec_col     (dec_col)
  );

endmodule
