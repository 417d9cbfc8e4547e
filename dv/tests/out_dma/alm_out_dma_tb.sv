// =============================================================================
// alm_out_dma_tb.sv : flat test wrapper for the output DMA
// =============================================================================

// Ports of the wrapper, all sampled on the rising edge of clk. The AXI4 master
// uses the usual m_axi_* names, so a memory model can attach by prefix.
//
//   Port                Dir  Width          Use
//   ------------------  ---  -------------  -----------------------------------------
//   clk, rst_n          in   1              clock, synchronous active-low reset
//   param_we            in   1              load param_data into slot param_slot
//   param_slot          in   3              slot index
//   param_data          in   PARAM_BITS     packed alm_pkg::job_param_t
//   status_we           in   1              load status_data into status_slot
//   status_slot         in   3              slot index
//   status_data         in   16             slot status flags
//   slot_ready          in   8              per-slot ready level
//   slot_lap            in   8              per-slot lap bit (tag bit 3)
//   slot_abort          in   8              per-slot abort level
//   slot_wb_done        in   8              per-slot HARQ write-back done level
//   payload_valid       in   1              payload beat valid
//   payload_ready       out  1              payload beat ready
//   payload_job         in   4              job tag
//   payload_data        in   64             byte k in bits 8k+7:8k
//   payload_bytes       in   4              valid bytes from byte 0, 8 except on last
//   payload_last        in   1              last beat of the job
//   status_valid        in   1              CB status valid
//   status_ready        out  1              CB status ready
//   status_job          in   4              job tag
//   status_cb           in   8              CB index
//   status_crc_ok       in   1              CB CRC passed
//   status_skipped      in   1              CB was skipped
//   status_iterations   in   5              iterations used
//   status_last_cb      in   1              last CB of the job
//   status_tb_crc_ok    in   1              TB CRC passed (last CB only)
//   uci_valid           in   1              UCI report valid, one per job in job order
//   uci_ready           out  1              UCI report ready
//   uci_job             in   4              job tag
//   uci_wr_err          in   1              a UCI write of the job returned an error
//   m_axi_awid          out  4              always 3
//   m_axi_awaddr        out  40             burst address
//   m_axi_awlen         out  8              beats minus one
//   m_axi_awsize        out  3              always 5 (32-byte beats)
//   m_axi_awburst       out  2              always INCR
//   m_axi_awcache       out  4              always 0011
//   m_axi_awprot        out  3              always 000
//   m_axi_awvalid       out  1
//   m_axi_awready       in   1
//   m_axi_wdata         out  256
//   m_axi_wstrb         out  32
//   m_axi_wlast         out  1
//   m_axi_wvalid        out  1
//   m_axi_wready        in   1
//   m_axi_bid           in   4              ignored, only ID 3 is issued
//   m_axi_bresp         in   2
//   m_axi_bvalid        in   1
//   m_axi_bready        out  1
//   retire_valid        out  1              one-cycle pulse per retired job
//   retire_job          out  4              job tag, in tag order
//   retire_record_err   out  1              record write returned an error

module alm_out_dma_tb
  import alm_pkg::*;
#(
    localparam int PARAM_BITS = $bits(job_param_t)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // slot table
    input  logic                  param_we,
    input  logic [    SLOT_W-1:0] param_slot,
    input  logic [PARAM_BITS-1:0] param_data,
    input  logic                  status_we,
    input  logic [    SLOT_W-1:0] status_slot,
    input  logic [  STATUS_W-1:0] status_data,
    input  logic [ JOB_SLOTS-1:0] slot_ready,
    input  logic [ JOB_SLOTS-1:0] slot_lap,
    input  logic [ JOB_SLOTS-1:0] slot_abort,
    input  logic [ JOB_SLOTS-1:0] slot_wb_done,
    // payload
    input  logic                  payload_valid,
    output logic                  payload_ready,
    input  logic [     SEQ_W-1:0] payload_job,
    input  logic [          63:0] payload_data,
    input  logic [           3:0] payload_bytes,
    input  logic                  payload_last,
    // CB status
    input  logic                  status_valid,
    output logic                  status_ready,
    input  logic [     SEQ_W-1:0] status_job,
    input  logic [      CB_W-1:0] status_cb,
    input  logic                  status_crc_ok,
    input  logic                  status_skipped,
    input  logic [    ITER_W-1:0] status_iterations,
    input  logic                  status_last_cb,
    input  logic                  status_tb_crc_ok,
    // UCI reports
    input  logic                  uci_valid,
    output logic                  uci_ready,
    input  logic [     SEQ_W-1:0] uci_job,
    input  logic                  uci_wr_err,
    // AXI4 write master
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
    // retirement
    output logic                  retire_valid,
    output logic [     SEQ_W-1:0] retire_job,
    output logic                  retire_record_err
);

  // ===========================================================================
  // Slot table
  // ===========================================================================

  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_slot_rd_if #(.T(out_front_slot_t)) front_rd ();
  alm_slot_rd_if #(.T(out_burst_slot_t)) burst_rd ();
  alm_slot_rd_if #(.T(out_record_slot_t)) record_rd ();
  alm_slot_rd_if #(.T(status_t)) status_rd ();

  alm_tb_slot_table u_slot_table (
      .clk        (clk),
      .param_we   (param_we),
      .param_slot (param_slot),
      .param_data (param_data),
      .status_we  (status_we),
      .status_slot(status_slot),
      .status_data(status_data),
      .ready      (slot_ready),
      .lap        (slot_lap),
      .abort      (slot_abort),
      .wb_done    (slot_wb_done),
      .slots      (slots),
      .slot_view  (slot_view)
  );

  // Read ports answered from the table. The front, burst and record ports
  // are registered as in job control, with a write to their slot passed
  // through.
  job_param_t front_next;
  job_param_t burst_next;
  job_param_t record_next;

  assign front_next  = (param_we && (param_slot == front_rd.slot)) ? job_param_t'(param_data)
                     : slot_view.param[front_rd.slot];
  assign burst_next  = (param_we && (param_slot == burst_rd.slot)) ? job_param_t'(param_data)
                     : slot_view.param[burst_rd.slot];
  assign record_next = (param_we && (param_slot == record_rd.slot)) ? job_param_t'(param_data)
                     : slot_view.param[record_rd.slot];

  always_ff @(posedge clk) begin
    front_rd.fields  <= out_front_slot(front_next);
    burst_rd.fields  <= out_burst_slot(burst_next);
    record_rd.fields <= out_record_slot(record_next);
  end

  assign status_rd.fields = slot_view.status[status_rd.slot];

  // ===========================================================================
  // Input streams
  // ===========================================================================

  alm_stream_if #(
      .T(payload_beat_t)
  ) payload (
      .clk  (clk),
      .rst_n(rst_n)
  );

  alm_stream_if #(
      .T(cb_status_t)
  ) cb_status (
      .clk  (clk),
      .rst_n(rst_n)
  );

  alm_stream_if #(
      .T(uci_done_t)
  ) uci_done (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign payload.valid             = payload_valid;
  assign payload_ready             = payload.ready;
  assign payload.data.job          = payload_job;
  assign payload.data.data         = payload_data;
  assign payload.data.bytes        = payload_bytes;
  assign payload.data.last         = payload_last;

  assign cb_status.valid           = status_valid;
  assign status_ready              = cb_status.ready;
  assign cb_status.data.job        = status_job;
  assign cb_status.data.cb         = status_cb;
  assign cb_status.data.crc_ok     = status_crc_ok;
  assign cb_status.data.skipped    = status_skipped;
  assign cb_status.data.iterations = status_iterations;
  assign cb_status.data.last_cb    = status_last_cb;
  assign cb_status.data.tb_crc_ok  = status_tb_crc_ok;

  assign uci_done.valid            = uci_valid;
  assign uci_ready                 = uci_done.ready;
  assign uci_done.data.job         = uci_job;
  assign uci_done.data.wr_err      = uci_wr_err;

  // ===========================================================================
  // AXI4 write master
  // ===========================================================================

  alm_axi_wr_if out_wr ();

  alm_tb_axi_wr_port #(
      .ID(ID_OUT)
  ) u_axi_wr_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .requester    (out_wr),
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
  // Retirement
  // ===========================================================================

  alm_retire_if retire ();

  assign retire_valid      = retire.valid;
  assign retire_job        = retire.job;
  assign retire_record_err = retire.record_err;

  // ===========================================================================
  // Unit
  // ===========================================================================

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
