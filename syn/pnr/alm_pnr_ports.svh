// =============================================================================
// alm_pnr_ports.svh : flat-port macros for unit layout wrappers
// =============================================================================

// Each interface role has a port macro and a wiring macro. Flat port names
// are the interface instance name, an underscore and the signal name.

`ifndef ALM_PNR_PORTS_SVH
`define ALM_PNR_PORTS_SVH

`define ALM_PNR_IN(n, s)  assign n.s = n``_``s;
`define ALM_PNR_OUT(n, s) assign n``_``s = n.s;

// -----------------------------------------------------------------------------
// Job slots
// -----------------------------------------------------------------------------

`define ALM_PNR_SLOTS_READER_PORTS(n) \
    input  logic [JOB_SLOTS-1:0] n``_ready, \
    input  logic [JOB_SLOTS-1:0] n``_lap, \
    input  logic [JOB_SLOTS-1:0] n``_abort, \
    input  logic [JOB_SLOTS-1:0] n``_wb_done

`define ALM_PNR_SLOTS_READER_WIRES(n) \
  alm_slot_if n (); \
  `ALM_PNR_IN(n, ready) \
  `ALM_PNR_IN(n, lap) \
  `ALM_PNR_IN(n, abort) \
  `ALM_PNR_IN(n, wb_done)

`define ALM_PNR_SLOTS_OWNER_PORTS(n) \
    output logic [JOB_SLOTS-1:0] n``_ready, \
    output logic [JOB_SLOTS-1:0] n``_lap, \
    output logic [JOB_SLOTS-1:0] n``_abort, \
    output logic [JOB_SLOTS-1:0] n``_wb_done

`define ALM_PNR_SLOTS_OWNER_WIRES(n) \
  alm_slot_if n (); \
  `ALM_PNR_OUT(n, ready) \
  `ALM_PNR_OUT(n, lap) \
  `ALM_PNR_OUT(n, abort) \
  `ALM_PNR_OUT(n, wb_done)

// A read port: the unit sends a slot index and takes its own fields
`define ALM_PNR_SLOT_RD_READER_PORTS(n, fields_t) \
    output logic [SLOT_W-1:0] n``_slot, \
    input  fields_t           n``_fields

`define ALM_PNR_SLOT_RD_READER_WIRES(n, fields_t) \
  alm_slot_rd_if #(.T(fields_t)) n (); \
  `ALM_PNR_OUT(n, slot) \
  `ALM_PNR_IN(n, fields)

`define ALM_PNR_SLOT_RD_PROVIDER_PORTS(n, fields_t) \
    input  logic [SLOT_W-1:0] n``_slot, \
    output fields_t           n``_fields

`define ALM_PNR_SLOT_RD_PROVIDER_WIRES(n, fields_t) \
  alm_slot_rd_if #(.T(fields_t)) n (); \
  `ALM_PNR_IN(n, slot) \
  `ALM_PNR_OUT(n, fields)

// The whole-table view feeds bound checkers only, so it has no pins. A unit
// gets it tied off, and the table's copy is left unread.
`define ALM_PNR_SLOT_VIEW_MONITOR_WIRES(n) \
  alm_slot_view_if n (); \
  assign n.param  = '{default: '0}; \
  assign n.status = '{default: '0};

`define ALM_PNR_SLOT_VIEW_OWNER_WIRES(n) \
  alm_slot_view_if n ();

// -----------------------------------------------------------------------------
// Streams
// -----------------------------------------------------------------------------

`define ALM_PNR_STREAM_SINK_PORTS(n, data_t) \
    input  logic  n``_valid, \
    input  data_t n``_data, \
    output logic  n``_ready

`define ALM_PNR_STREAM_SINK_WIRES(n, data_t) \
  alm_stream_if #(.T(data_t)) n (.clk(clk), .rst_n(rst_n)); \
  `ALM_PNR_IN(n, valid) \
  `ALM_PNR_IN(n, data) \
  `ALM_PNR_OUT(n, ready)

`define ALM_PNR_STREAM_SOURCE_PORTS(n, data_t) \
    output logic  n``_valid, \
    output data_t n``_data, \
    input  logic  n``_ready

`define ALM_PNR_STREAM_SOURCE_WIRES(n, data_t) \
  alm_stream_if #(.T(data_t)) n (.clk(clk), .rst_n(rst_n)); \
  `ALM_PNR_OUT(n, valid) \
  `ALM_PNR_OUT(n, data) \
  `ALM_PNR_IN(n, ready)

// -----------------------------------------------------------------------------
// Flags, retirement and packet end
// -----------------------------------------------------------------------------

`define ALM_PNR_FLAG_SOURCE_PORTS(n) \
    output logic     n``_valid, \
    output job_tag_t n``_job, \
    output status_t  n``_flags

`define ALM_PNR_FLAG_SOURCE_WIRES(n) \
  alm_flag_if n (); \
  `ALM_PNR_OUT(n, valid) \
  `ALM_PNR_OUT(n, job) \
  `ALM_PNR_OUT(n, flags)

`define ALM_PNR_FLAG_SINK_PORTS(n) \
    input  logic     n``_valid, \
    input  job_tag_t n``_job, \
    input  status_t  n``_flags

`define ALM_PNR_FLAG_SINK_WIRES(n) \
  alm_flag_if n (); \
  `ALM_PNR_IN(n, valid) \
  `ALM_PNR_IN(n, job) \
  `ALM_PNR_IN(n, flags)

`define ALM_PNR_RETIRE_SOURCE_PORTS(n) \
    output logic     n``_valid, \
    output job_tag_t n``_job, \
    output logic     n``_record_err

`define ALM_PNR_RETIRE_SOURCE_WIRES(n) \
  alm_retire_if n (); \
  `ALM_PNR_OUT(n, valid) \
  `ALM_PNR_OUT(n, job) \
  `ALM_PNR_OUT(n, record_err)

`define ALM_PNR_RETIRE_SINK_PORTS(n) \
    input  logic     n``_valid, \
    input  job_tag_t n``_job, \
    input  logic     n``_record_err

`define ALM_PNR_RETIRE_SINK_WIRES(n) \
  alm_retire_if n (); \
  `ALM_PNR_IN(n, valid) \
  `ALM_PNR_IN(n, job) \
  `ALM_PNR_IN(n, record_err)

`define ALM_PNR_PACKET_DONE_SOURCE_PORTS(n) \
    output logic     n``_valid, \
    output job_tag_t n``_job

`define ALM_PNR_PACKET_DONE_SOURCE_WIRES(n) \
  alm_packet_done_if n (); \
  `ALM_PNR_OUT(n, valid) \
  `ALM_PNR_OUT(n, job)

`define ALM_PNR_PACKET_DONE_SINK_PORTS(n) \
    input  logic     n``_valid, \
    input  job_tag_t n``_job

`define ALM_PNR_PACKET_DONE_SINK_WIRES(n) \
  alm_packet_done_if n (); \
  `ALM_PNR_IN(n, valid) \
  `ALM_PNR_IN(n, job)

// -----------------------------------------------------------------------------
// HARQ contexts
// -----------------------------------------------------------------------------

`define ALM_PNR_HARQ_MANAGER_PORTS(n) \
    output logic     n``_fill_req, \
    output job_tag_t n``_fill_job, \
    input  logic     n``_fill_ack, \
    input  logic     n``_fill_as_new, \
    input  logic     n``_fill_lost, \
    output logic     n``_wb_valid, \
    output job_tag_t n``_wb_job, \
    output logic     n``_wb_failed

`define ALM_PNR_HARQ_MANAGER_WIRES(n) \
  alm_harq_if n (); \
  `ALM_PNR_OUT(n, fill_req) \
  `ALM_PNR_OUT(n, fill_job) \
  `ALM_PNR_IN(n, fill_ack) \
  `ALM_PNR_IN(n, fill_as_new) \
  `ALM_PNR_IN(n, fill_lost) \
  `ALM_PNR_OUT(n, wb_valid) \
  `ALM_PNR_OUT(n, wb_job) \
  `ALM_PNR_OUT(n, wb_failed)

`define ALM_PNR_HARQ_CONTEXTS_PORTS(n) \
    input  logic     n``_fill_req, \
    input  job_tag_t n``_fill_job, \
    output logic     n``_fill_ack, \
    output logic     n``_fill_as_new, \
    output logic     n``_fill_lost, \
    input  logic     n``_wb_valid, \
    input  job_tag_t n``_wb_job, \
    input  logic     n``_wb_failed

`define ALM_PNR_HARQ_CONTEXTS_WIRES(n) \
  alm_harq_if n (); \
  `ALM_PNR_IN(n, fill_req) \
  `ALM_PNR_IN(n, fill_job) \
  `ALM_PNR_OUT(n, fill_ack) \
  `ALM_PNR_OUT(n, fill_as_new) \
  `ALM_PNR_OUT(n, fill_lost) \
  `ALM_PNR_IN(n, wb_valid) \
  `ALM_PNR_IN(n, wb_job) \
  `ALM_PNR_IN(n, wb_failed)

// -----------------------------------------------------------------------------
// AXI read and write channels
// -----------------------------------------------------------------------------

`define ALM_PNR_AXI_RD_MASTER_PORTS(n) \
    output logic                  n``_ar_valid, \
    input  logic                  n``_ar_ready, \
    output logic [AXI_ADDR_W-1:0] n``_ar_addr, \
    output logic [AXI_LEN_W-1:0]  n``_ar_len, \
    input  logic                  n``_r_valid, \
    output logic                  n``_r_ready, \
    input  logic [AXI_DATA_W-1:0] n``_r_data, \
    input  logic [1:0]            n``_r_resp, \
    input  logic                  n``_r_last

`define ALM_PNR_AXI_RD_MASTER_WIRES(n) \
  alm_axi_rd_if n (); \
  `ALM_PNR_OUT(n, ar_valid) \
  `ALM_PNR_IN(n, ar_ready) \
  `ALM_PNR_OUT(n, ar_addr) \
  `ALM_PNR_OUT(n, ar_len) \
  `ALM_PNR_IN(n, r_valid) \
  `ALM_PNR_OUT(n, r_ready) \
  `ALM_PNR_IN(n, r_data) \
  `ALM_PNR_IN(n, r_resp) \
  `ALM_PNR_IN(n, r_last)

`define ALM_PNR_AXI_RD_SLAVE_PORTS(n) \
    input  logic                  n``_ar_valid, \
    output logic                  n``_ar_ready, \
    input  logic [AXI_ADDR_W-1:0] n``_ar_addr, \
    input  logic [AXI_LEN_W-1:0]  n``_ar_len, \
    output logic                  n``_r_valid, \
    input  logic                  n``_r_ready, \
    output logic [AXI_DATA_W-1:0] n``_r_data, \
    output logic [1:0]            n``_r_resp, \
    output logic                  n``_r_last

`define ALM_PNR_AXI_RD_SLAVE_WIRES(n) \
  alm_axi_rd_if n (); \
  `ALM_PNR_IN(n, ar_valid) \
  `ALM_PNR_OUT(n, ar_ready) \
  `ALM_PNR_IN(n, ar_addr) \
  `ALM_PNR_IN(n, ar_len) \
  `ALM_PNR_OUT(n, r_valid) \
  `ALM_PNR_IN(n, r_ready) \
  `ALM_PNR_OUT(n, r_data) \
  `ALM_PNR_OUT(n, r_resp) \
  `ALM_PNR_OUT(n, r_last)

`define ALM_PNR_AXI_WR_MASTER_PORTS(n) \
    output logic                  n``_aw_valid, \
    input  logic                  n``_aw_ready, \
    output logic [AXI_ADDR_W-1:0] n``_aw_addr, \
    output logic [AXI_LEN_W-1:0]  n``_aw_len, \
    output logic                  n``_w_valid, \
    input  logic                  n``_w_ready, \
    output logic [AXI_DATA_W-1:0] n``_w_data, \
    output logic [AXI_STRB_W-1:0] n``_w_strb, \
    output logic                  n``_w_last, \
    input  logic                  n``_b_valid, \
    output logic                  n``_b_ready, \
    input  logic [1:0]            n``_b_resp

`define ALM_PNR_AXI_WR_MASTER_WIRES(n) \
  alm_axi_wr_if n (); \
  `ALM_PNR_OUT(n, aw_valid) \
  `ALM_PNR_IN(n, aw_ready) \
  `ALM_PNR_OUT(n, aw_addr) \
  `ALM_PNR_OUT(n, aw_len) \
  `ALM_PNR_OUT(n, w_valid) \
  `ALM_PNR_IN(n, w_ready) \
  `ALM_PNR_OUT(n, w_data) \
  `ALM_PNR_OUT(n, w_strb) \
  `ALM_PNR_OUT(n, w_last) \
  `ALM_PNR_IN(n, b_valid) \
  `ALM_PNR_OUT(n, b_ready) \
  `ALM_PNR_IN(n, b_resp)

`define ALM_PNR_AXI_WR_SLAVE_PORTS(n) \
    input  logic                  n``_aw_valid, \
    output logic                  n``_aw_ready, \
    input  logic [AXI_ADDR_W-1:0] n``_aw_addr, \
    input  logic [AXI_LEN_W-1:0]  n``_aw_len, \
    input  logic                  n``_w_valid, \
    output logic                  n``_w_ready, \
    input  logic [AXI_DATA_W-1:0] n``_w_data, \
    input  logic [AXI_STRB_W-1:0] n``_w_strb, \
    input  logic                  n``_w_last, \
    output logic                  n``_b_valid, \
    input  logic                  n``_b_ready, \
    output logic [1:0]            n``_b_resp

`define ALM_PNR_AXI_WR_SLAVE_WIRES(n) \
  alm_axi_wr_if n (); \
  `ALM_PNR_IN(n, aw_valid) \
  `ALM_PNR_OUT(n, aw_ready) \
  `ALM_PNR_IN(n, aw_addr) \
  `ALM_PNR_IN(n, aw_len) \
  `ALM_PNR_IN(n, w_valid) \
  `ALM_PNR_OUT(n, w_ready) \
  `ALM_PNR_IN(n, w_data) \
  `ALM_PNR_IN(n, w_strb) \
  `ALM_PNR_IN(n, w_last) \
  `ALM_PNR_OUT(n, b_valid) \
  `ALM_PNR_IN(n, b_ready) \
  `ALM_PNR_OUT(n, b_resp)

// -----------------------------------------------------------------------------
// Code-block columns and decoder readout
// -----------------------------------------------------------------------------

`define ALM_PNR_CBB_COL_POOL_PORTS(n) \
    input  logic                    n``_req, \
    input  logic [BUF_W-1:0]        n``_req_buffer, \
    input  logic [COL_W-1:0]        n``_req_column, \
    output logic                    n``_rsp_valid, \
    output logic [P-1:0][LLR_W-1:0] n``_rsp_llr, \
    input  logic                    n``_release_valid, \
    input  logic [BUF_W-1:0]        n``_release_buffer

`define ALM_PNR_CBB_COL_POOL_WIRES(n) \
  alm_cbb_col_if n (); \
  `ALM_PNR_IN(n, req) \
  `ALM_PNR_IN(n, req_buffer) \
  `ALM_PNR_IN(n, req_column) \
  `ALM_PNR_OUT(n, rsp_valid) \
  `ALM_PNR_OUT(n, rsp_llr) \
  `ALM_PNR_IN(n, release_valid) \
  `ALM_PNR_IN(n, release_buffer)

`define ALM_PNR_CBB_COL_DECODER_PORTS(n) \
    output logic                    n``_req, \
    output logic [BUF_W-1:0]        n``_req_buffer, \
    output logic [COL_W-1:0]        n``_req_column, \
    input  logic                    n``_rsp_valid, \
    input  logic [P-1:0][LLR_W-1:0] n``_rsp_llr, \
    output logic                    n``_release_valid, \
    output logic [BUF_W-1:0]        n``_release_buffer

`define ALM_PNR_CBB_COL_DECODER_WIRES(n) \
  alm_cbb_col_if n (); \
  `ALM_PNR_OUT(n, req) \
  `ALM_PNR_OUT(n, req_buffer) \
  `ALM_PNR_OUT(n, req_column) \
  `ALM_PNR_IN(n, rsp_valid) \
  `ALM_PNR_IN(n, rsp_llr) \
  `ALM_PNR_OUT(n, release_valid) \
  `ALM_PNR_OUT(n, release_buffer)

`define ALM_PNR_READOUT_DECODER_PORTS(n) \
    output logic        n``_col_valid, \
    input  logic        n``_col_ready, \
    output dec_column_t n``_col, \
    input  logic        n``_crc_valid, \
    input  logic        n``_crc_pass, \
    output logic        n``_done_valid, \
    input  logic        n``_done_ready, \
    output dec_done_t   n``_done

`define ALM_PNR_READOUT_DECODER_WIRES(n) \
  alm_readout_if n (); \
  `ALM_PNR_OUT(n, col_valid) \
  `ALM_PNR_IN(n, col_ready) \
  `ALM_PNR_OUT(n, col) \
  `ALM_PNR_IN(n, crc_valid) \
  `ALM_PNR_IN(n, crc_pass) \
  `ALM_PNR_OUT(n, done_valid) \
  `ALM_PNR_IN(n, done_ready) \
  `ALM_PNR_OUT(n, done)

`define ALM_PNR_READOUT_DESEG_PORTS(n) \
    input  logic        n``_col_valid, \
    output logic        n``_col_ready, \
    input  dec_column_t n``_col, \
    output logic        n``_crc_valid, \
    output logic        n``_crc_pass, \
    input  logic        n``_done_valid, \
    output logic        n``_done_ready, \
    input  dec_done_t   n``_done

`define ALM_PNR_READOUT_DESEG_WIRES(n) \
  alm_readout_if n (); \
  `ALM_PNR_IN(n, col_valid) \
  `ALM_PNR_OUT(n, col_ready) \
  `ALM_PNR_IN(n, col) \
  `ALM_PNR_OUT(n, crc_valid) \
  `ALM_PNR_OUT(n, crc_pass) \
  `ALM_PNR_IN(n, done_valid) \
  `ALM_PNR_OUT(n, done_ready) \
  `ALM_PNR_IN(n, done)

// -----------------------------------------------------------------------------
// Code-block buffer pool
// -----------------------------------------------------------------------------

`define ALM_PNR_CBB_FILL_MANAGER_PORTS(n) \
    input  logic                              n``_free, \
    input  logic [BUF_W-1:0]                  n``_buffer, \
    output logic                              n``_clear, \
    output logic                              n``_wr_valid, \
    output logic [WORD_W-1:0]                 n``_wr_word, \
    output logic [GROUP_W-1:0]                n``_wr_group, \
    output logic [GROUP_LANES-1:0][LLR_W-1:0] n``_wr_llr, \
    output logic                              n``_pending, \
    output logic                              n``_done, \
    output cb_token_t                         n``_token

`define ALM_PNR_CBB_FILL_MANAGER_WIRES(n) \
  alm_cbb_fill_if n (); \
  `ALM_PNR_IN(n, free) \
  `ALM_PNR_IN(n, buffer) \
  `ALM_PNR_OUT(n, clear) \
  `ALM_PNR_OUT(n, wr_valid) \
  `ALM_PNR_OUT(n, wr_word) \
  `ALM_PNR_OUT(n, wr_group) \
  `ALM_PNR_OUT(n, wr_llr) \
  `ALM_PNR_OUT(n, pending) \
  `ALM_PNR_OUT(n, done) \
  `ALM_PNR_OUT(n, token)

`define ALM_PNR_CBB_FILL_POOL_PORTS(n) \
    output logic                              n``_free, \
    output logic [BUF_W-1:0]                  n``_buffer, \
    input  logic                              n``_clear, \
    input  logic                              n``_wr_valid, \
    input  logic [WORD_W-1:0]                 n``_wr_word, \
    input  logic [GROUP_W-1:0]                n``_wr_group, \
    input  logic [GROUP_LANES-1:0][LLR_W-1:0] n``_wr_llr, \
    input  logic                              n``_pending, \
    input  logic                              n``_done, \
    input  cb_token_t                         n``_token

`define ALM_PNR_CBB_FILL_POOL_WIRES(n) \
  alm_cbb_fill_if n (); \
  `ALM_PNR_OUT(n, free) \
  `ALM_PNR_OUT(n, buffer) \
  `ALM_PNR_IN(n, clear) \
  `ALM_PNR_IN(n, wr_valid) \
  `ALM_PNR_IN(n, wr_word) \
  `ALM_PNR_IN(n, wr_group) \
  `ALM_PNR_IN(n, wr_llr) \
  `ALM_PNR_IN(n, pending) \
  `ALM_PNR_IN(n, done) \
  `ALM_PNR_IN(n, token)

`define ALM_PNR_CBB_RMW_COMBINER_PORTS(n) \
    input  logic                                               n``_ready, \
    input  cb_token_t                                          n``_token, \
    input  logic                                               n``_next_ready, \
    input  cb_token_t                                          n``_next_token, \
    input  logic                                               n``_fill_pending, \
    input  cb_token_t                                          n``_fill_token, \
    output logic [LANE_GROUPS-1:0]                             n``_rd, \
    output logic [LANE_GROUPS-1:0]                             n``_wr, \
    output logic [LANE_GROUPS-1:0][BUF_W-1:0]                  n``_rd_buffer, \
    output logic [LANE_GROUPS-1:0][BUF_W-1:0]                  n``_wr_buffer, \
    output logic [LANE_GROUPS-1:0][WORD_W-1:0]                 n``_rd_addr, \
    output logic [LANE_GROUPS-1:0][WORD_W-1:0]                 n``_wr_addr, \
    output logic [LANE_GROUPS-1:0][GROUP_LANES-1:0][ACC_W-1:0] n``_wdata, \
    input  logic [LANE_GROUPS-1:0][GROUP_LANES-1:0][ACC_W-1:0] n``_rdata, \
    output logic                                               n``_done, \
    output logic                                               n``_skip

`define ALM_PNR_CBB_RMW_COMBINER_WIRES(n) \
  alm_cbb_rmw_if n (); \
  `ALM_PNR_IN(n, ready) \
  `ALM_PNR_IN(n, token) \
  `ALM_PNR_IN(n, next_ready) \
  `ALM_PNR_IN(n, next_token) \
  `ALM_PNR_IN(n, fill_pending) \
  `ALM_PNR_IN(n, fill_token) \
  `ALM_PNR_OUT(n, rd) \
  `ALM_PNR_OUT(n, wr) \
  `ALM_PNR_OUT(n, rd_buffer) \
  `ALM_PNR_OUT(n, wr_buffer) \
  `ALM_PNR_OUT(n, rd_addr) \
  `ALM_PNR_OUT(n, wr_addr) \
  `ALM_PNR_OUT(n, wdata) \
  `ALM_PNR_IN(n, rdata) \
  `ALM_PNR_OUT(n, done) \
  `ALM_PNR_OUT(n, skip)

`define ALM_PNR_CBB_RMW_POOL_PORTS(n) \
    output logic                                               n``_ready, \
    output cb_token_t                                          n``_token, \
    output logic                                               n``_next_ready, \
    output cb_token_t                                          n``_next_token, \
    output logic                                               n``_fill_pending, \
    output cb_token_t                                          n``_fill_token, \
    input  logic [LANE_GROUPS-1:0]                             n``_rd, \
    input  logic [LANE_GROUPS-1:0]                             n``_wr, \
    input  logic [LANE_GROUPS-1:0][BUF_W-1:0]                  n``_rd_buffer, \
    input  logic [LANE_GROUPS-1:0][BUF_W-1:0]                  n``_wr_buffer, \
    input  logic [LANE_GROUPS-1:0][WORD_W-1:0]                 n``_rd_addr, \
    input  logic [LANE_GROUPS-1:0][WORD_W-1:0]                 n``_wr_addr, \
    input  logic [LANE_GROUPS-1:0][GROUP_LANES-1:0][ACC_W-1:0] n``_wdata, \
    output logic [LANE_GROUPS-1:0][GROUP_LANES-1:0][ACC_W-1:0] n``_rdata, \
    input  logic                                               n``_done, \
    input  logic                                               n``_skip

`define ALM_PNR_CBB_RMW_POOL_WIRES(n) \
  alm_cbb_rmw_if n (); \
  `ALM_PNR_OUT(n, ready) \
  `ALM_PNR_OUT(n, token) \
  `ALM_PNR_OUT(n, next_ready) \
  `ALM_PNR_OUT(n, next_token) \
  `ALM_PNR_OUT(n, fill_pending) \
  `ALM_PNR_OUT(n, fill_token) \
  `ALM_PNR_IN(n, rd) \
  `ALM_PNR_IN(n, wr) \
  `ALM_PNR_IN(n, rd_buffer) \
  `ALM_PNR_IN(n, wr_buffer) \
  `ALM_PNR_IN(n, rd_addr) \
  `ALM_PNR_IN(n, wr_addr) \
  `ALM_PNR_IN(n, wdata) \
  `ALM_PNR_OUT(n, rdata) \
  `ALM_PNR_IN(n, done) \
  `ALM_PNR_IN(n, skip)

`define ALM_PNR_CBB_DRAIN_MANAGER_PORTS(n) \
    input  logic                              n``_enter, \
    input  cb_token_t                         n``_token, \
    output logic                              n``_rd_valid, \
    input  logic                              n``_rd_ready, \
    output logic [BUF_W-1:0]                  n``_rd_buffer, \
    output logic [WORD_W-1:0]                 n``_rd_word, \
    output logic [GROUP_W-1:0]                n``_rd_group, \
    input  logic                              n``_rsp_valid, \
    input  logic [GROUP_LANES-1:0][LLR_W-1:0] n``_rsp_llr, \
    output logic                              n``_wb_done, \
    output logic [BUF_W-1:0]                  n``_wb_buffer

`define ALM_PNR_CBB_DRAIN_MANAGER_WIRES(n) \
  alm_cbb_drain_if n (); \
  `ALM_PNR_IN(n, enter) \
  `ALM_PNR_IN(n, token) \
  `ALM_PNR_OUT(n, rd_valid) \
  `ALM_PNR_IN(n, rd_ready) \
  `ALM_PNR_OUT(n, rd_buffer) \
  `ALM_PNR_OUT(n, rd_word) \
  `ALM_PNR_OUT(n, rd_group) \
  `ALM_PNR_IN(n, rsp_valid) \
  `ALM_PNR_IN(n, rsp_llr) \
  `ALM_PNR_OUT(n, wb_done) \
  `ALM_PNR_OUT(n, wb_buffer)

`define ALM_PNR_CBB_DRAIN_POOL_PORTS(n) \
    output logic                              n``_enter, \
    output cb_token_t                         n``_token, \
    input  logic                              n``_rd_valid, \
    output logic                              n``_rd_ready, \
    input  logic [BUF_W-1:0]                  n``_rd_buffer, \
    input  logic [WORD_W-1:0]                 n``_rd_word, \
    input  logic [GROUP_W-1:0]                n``_rd_group, \
    output logic                              n``_rsp_valid, \
    output logic [GROUP_LANES-1:0][LLR_W-1:0] n``_rsp_llr, \
    input  logic                              n``_wb_done, \
    input  logic [BUF_W-1:0]                  n``_wb_buffer

`define ALM_PNR_CBB_DRAIN_POOL_WIRES(n) \
  alm_cbb_drain_if n (); \
  `ALM_PNR_OUT(n, enter) \
  `ALM_PNR_OUT(n, token) \
  `ALM_PNR_IN(n, rd_valid) \
  `ALM_PNR_OUT(n, rd_ready) \
  `ALM_PNR_IN(n, rd_buffer) \
  `ALM_PNR_IN(n, rd_word) \
  `ALM_PNR_IN(n, rd_group) \
  `ALM_PNR_OUT(n, rsp_valid) \
  `ALM_PNR_OUT(n, rsp_llr) \
  `ALM_PNR_IN(n, wb_done) \
  `ALM_PNR_IN(n, wb_buffer)

`endif
