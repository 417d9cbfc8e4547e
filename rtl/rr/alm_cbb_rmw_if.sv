// =============================================================================
// alm_cbb_rmw_if.sv : rate recovery read-modify-write of the COMBINE buffer
// =============================================================================

interface alm_cbb_rmw_if
  import alm_pkg::*;
();

  // buffer at the combine pointer holds a filled CB, and so does the one
  // after it when next_ready is high
  logic                                                    ready;
  // verilator lint_off UNUSEDSIGNAL
  cb_token_t                                               token;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                    next_ready;
  // verilator lint_off UNUSEDSIGNAL
  cb_token_t                                               next_token;
  // verilator lint_on UNUSEDSIGNAL

  // the fill after the last filled buffer has begun, for the combiner's
  // set-up; its skip bit is not final before the buffer is filled
  logic                                                    fill_pending;
  // verilator lint_off UNUSEDSIGNAL
  cb_token_t                                               fill_token;
  // verilator lint_on UNUSEDSIGNAL

  // one access per bank and cycle to a buffer holding a filled CB; rdata
  // follows a read by two cycles and reads as zero where the word's valid
  // bit is clear
  logic      [LANE_GROUPS-1:0]                             rd;
  logic      [LANE_GROUPS-1:0]                             wr;
  logic      [LANE_GROUPS-1:0][      BUF_W-1:0]            rd_buffer;
  logic      [LANE_GROUPS-1:0][      BUF_W-1:0]            wr_buffer;
  logic      [LANE_GROUPS-1:0][     WORD_W-1:0]            rd_addr;
  logic      [LANE_GROUPS-1:0][     WORD_W-1:0]            wr_addr;
  logic      [LANE_GROUPS-1:0][GROUP_LANES-1:0][ACC_W-1:0] wdata;
  logic      [LANE_GROUPS-1:0][GROUP_LANES-1:0][ACC_W-1:0] rdata;

  // every write to the buffer at the combine pointer has landed, the buffer
  // moves to DRAIN
  logic                                                    done;
  logic                                                    skip;

  modport combiner(
      input ready,
      input token,
      input next_ready,
      input next_token,
      input fill_pending,
      input fill_token,
      output rd,
      output wr,
      output rd_buffer,
      output wr_buffer,
      output rd_addr,
      output wr_addr,
      output wdata,
      input rdata,
      output done,
      output skip
  );
  modport pool(
      output ready,
      output token,
      output next_ready,
      output next_token,
      output fill_pending,
      output fill_token,
      input rd,
      input wr,
      input rd_buffer,
      input wr_buffer,
      input rd_addr,
      input wr_addr,
      input wdata,
      output rdata,
      input done,
      input skip
  );

endinterface
