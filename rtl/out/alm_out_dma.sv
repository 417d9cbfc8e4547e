// =============================================================================
// alm_out_dma.sv : payload and completion-record writer
// =============================================================================

module alm_out_dma
  import alm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_if.reader       slots,
          alm_slot_rd_if.reader    front_rd,
          alm_slot_rd_if.reader    burst_rd,
          alm_slot_rd_if.reader    record_rd,
          alm_slot_rd_if.reader    status_rd,
          alm_slot_view_if.monitor slot_view,
          alm_stream_if.sink       payload,
          alm_stream_if.sink       cb_status,
          alm_stream_if.sink       uci_done,
          alm_axi_wr_if.master     out_wr,
          alm_retire_if.source     retire
);

  localparam int LineBytes = AXI_DATA_W / 8;
  localparam int LineShift = $clog2(LineBytes);
  localparam int Quarters = AXI_DATA_W / 64;
  localparam int QuarterW = $clog2(Quarters);
  localparam int LineCntW = TBS_W - 3 - LineShift + 1;
  localparam int BurstW = $clog2(BURST_BEATS + 1);
  localparam int PageLines = 4096 / LineBytes;
  localparam int PageLineW = $clog2(PageLines);
  localparam int Outstanding = 16;
  localparam int PendingW = $clog2(Outstanding + 1);

  typedef enum logic [1:0] {
    WR_PAYLOAD,
    WR_RECORD,
    WR_NONE
  } write_kind_e;

  typedef enum logic [1:0] {
    IS_IDLE,
    IS_AW,
    IS_W,
    IS_DROP
  } issue_state_e;

  typedef struct packed {
    write_kind_e kind;
    job_tag_t    job;
  } pending_t;

  // ===========================================================================
  // Interface mirrors
  // ===========================================================================

  logic                  aw_valid;
  logic                  aw_ready;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [ AXI_LEN_W-1:0] aw_len;
  logic                  w_valid;
  logic                  w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;
  logic                  b_valid;
  logic                  b_ready;
  logic [           1:0] b_resp;

  assign out_wr.aw_valid = aw_valid;
  assign aw_ready        = out_wr.aw_ready;
  assign out_wr.aw_addr  = aw_addr;
  assign out_wr.aw_len   = aw_len;
  assign out_wr.w_valid  = w_valid;
  assign w_ready         = out_wr.w_ready;
  assign out_wr.w_data   = w_data;
  assign out_wr.w_strb   = w_strb;
  assign out_wr.w_last   = w_last;
  assign b_valid         = out_wr.b_valid;
  assign out_wr.b_ready  = b_ready;
  assign b_resp          = out_wr.b_resp;

  // ===========================================================================
  // Per-slot write state
  // ===========================================================================

  logic     [JOB_SLOTS-1:0] out_err;
  logic     [ PendingW-1:0] pending        [JOB_SLOTS];

  // ===========================================================================
  // Intake of the front job
  // ===========================================================================

  job_tag_t                 front_tag;
  job_tag_t                 front_tag_next;
  logic                     front_live;
  logic                     front_data;
  logic                     pay_done;
  logic                     stat_done;
  logic                     record_full;
  logic                     record_release;
  logic                     front_complete;

  logic                     pay_fire;
  logic                     stat_fire;
  logic                     line_in_ready;

  assign front_live = rst_n && tag_live(front_tag, slots.ready, slots.lap);
  assign front_data = !front_rd.fields.param_err && !front_rd.fields.no_record
                      && (front_rd.fields.c != '0);

  assign payload.ready = front_live && front_data && !pay_done && line_in_ready;
  assign cb_status.ready = front_live && front_data && !stat_done && !record_full;
  assign pay_fire = payload.valid && payload.ready;
  assign stat_fire = cb_status.valid && cb_status.ready;

  // Tags, CB index and byte count are checked by the bound checker only
  logic [SEQ_W+4+SEQ_W+CB_W-1:0] unused_intake;
  assign unused_intake = {
    payload.data.job, payload.data.bytes, cb_status.data.job, cb_status.data.cb
  };

  assign front_complete  = front_live && !record_full && (pay_done || !front_data)
                           && (stat_done || !front_data);
  assign front_tag_next = front_complete ? tag_next(front_tag) : front_tag;

  // The front, burst and record ports are registered in the table, so each
  // is given the tag that its register takes at the next edge.
  assign front_rd.slot = rst_n ? tag_slot(front_tag_next) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_tag   <= '0;
      pay_done    <= 1'b0;
      stat_done   <= 1'b0;
      record_full <= 1'b0;
    end else begin
      front_tag <= front_tag_next;
      if (front_complete) begin
        pay_done    <= 1'b0;
        stat_done   <= 1'b0;
        record_full <= 1'b1;
      end else begin
        if (pay_fire && payload.data.last) begin
          pay_done <= 1'b1;
        end
        if (stat_fire && cb_status.data.last_cb) begin
          stat_done <= 1'b1;
        end
        if (record_release) begin
          record_full <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Line assembly
  // ===========================================================================

  logic [  QuarterW-1:0] quarter;
  logic [AXI_DATA_W-1:0] line_q;
  logic [AXI_DATA_W-1:0] line_in;
  logic                  line_push;

  assign line_push = pay_fire && ((quarter == QuarterW'(Quarters - 1)) || payload.data.last);

  always_comb begin
    line_in = '0;
    for (int index = 0; index < Quarters; index++) begin
      if (QuarterW'(index) == quarter) begin
        line_in[64*index+:64] = payload.data.data;
      end else if (QuarterW'(index) < quarter) begin
        line_in[64*index+:64] = line_q[64*index+:64];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quarter <= '0;
    end else if (pay_fire) begin
      quarter <= payload.data.last ? '0 : quarter + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pay_fire) begin
      line_q <= line_in;
    end
  end

  logic                             line_out_valid;
  logic                             line_pop;
  logic [           AXI_DATA_W-1:0] line_out;
  logic [$clog2(BURST_BEATS+1)-1:0] line_count;

  alm_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BURST_BEATS)
  ) u_line_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_push),
      .in_ready (line_in_ready),
      .in_data  (line_in),
      .out_valid(line_out_valid),
      .out_ready(line_pop),
      .out_data (line_out),
      .count    (line_count)
  );

  // ===========================================================================
  // Record collection
  // ===========================================================================

  logic [      CB_CNT_W-1:0] rec_cb_count;
  logic [RECORD_COUNT_W-1:0] rec_pass_count;
  logic [RECORD_COUNT_W-1:0] rec_skip_count;
  logic                      rec_tb_crc_ok;
  logic [ RECORD_LINE_W-1:0] rec_line_index;
  logic [    AXI_DATA_W-1:0] rec_line;

  alm_out_record u_record (
      .clk         (clk),
      .rst_n       (rst_n),
      .status_valid(stat_fire),
      .crc_ok      (cb_status.data.crc_ok),
      .skipped     (cb_status.data.skipped),
      .iterations  (cb_status.data.iterations),
      .last_cb     (cb_status.data.last_cb),
      .tb_crc_ok_in(cb_status.data.tb_crc_ok),
      .clear       (record_release),
      .cb_count    (rec_cb_count),
      .pass_count  (rec_pass_count),
      .skip_count  (rec_skip_count),
      .tb_crc_ok   (rec_tb_crc_ok),
      .line_index  (rec_line_index),
      .line_data   (rec_line)
  );

  // ===========================================================================
  // Payload bursts
  // ===========================================================================

  job_tag_t                  burst_tag;
  job_tag_t                  burst_tag_next;
  logic                      burst_end;
  logic     [    SLOT_W-1:0] burst_slot;
  logic                      burst_active;
  logic     [ LineShift-1:0] burst_tail;
  logic     [  LineCntW-1:0] burst_lines_left;
  logic     [AXI_ADDR_W-1:0] burst_addr;
  logic     [  LineCntW-1:0] load_lines;
  logic                      load_data;
  logic                      burst_load;
  logic     [    BurstW-1:0] burst_len;
  logic     [   PageLineW:0] page_left;
  logic                      pay_req;
  logic                      pay_drop;
  logic                      pay_grant;

  assign burst_slot = tag_slot(burst_tag);
  assign load_data  = !burst_rd.fields.param_err && !burst_rd.fields.no_record
                      && (burst_rd.fields.c != '0);
  assign load_lines = load_data ? LineCntW'((burst_rd.fields.tbs + TBS_W'(8 * LineBytes - 1))
                                            >> (3 + LineShift)) : '0;
  assign burst_load = !burst_active && tag_live(burst_tag, slots.ready, slots.lap);

  // Burst length, capped by the job's lines and the 4 KB page
  assign page_left = (PageLineW + 1)'(PageLines) - (PageLineW + 1)'(burst_addr[11:LineShift]);
  always_comb begin
    burst_len = BurstW'(BURST_BEATS);
    if (burst_lines_left < LineCntW'(burst_len)) begin
      burst_len = BurstW'(burst_lines_left);
    end
    if (page_left < (PageLineW + 1)'(burst_len)) begin
      burst_len = BurstW'(page_left);
    end
  end

  assign pay_req = burst_active && (line_count >= ($clog2(BURST_BEATS + 1))'(burst_len));
  assign pay_drop = slots.abort[burst_slot] || out_err[burst_slot];

  assign burst_end = pay_grant && (burst_lines_left == LineCntW'(burst_len));
  assign burst_tag_next = ((burst_load && (load_lines == '0)) || (!burst_load && burst_end))
                          ? tag_next(
      burst_tag
  ) : burst_tag;
  assign burst_rd.slot = rst_n ? tag_slot(burst_tag_next) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_tag    <= '0;
      burst_active <= 1'b0;
    end else begin
      burst_tag <= burst_tag_next;
      if (burst_load) begin
        burst_active <= (load_lines != '0);
      end else if (burst_end) begin
        burst_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (burst_load) begin
      burst_lines_left <= load_lines;
      burst_addr       <= burst_rd.fields.out_addr;
      burst_tail       <= burst_rd.fields.tbs[LineShift+2:3];
    end else if (pay_grant) begin
      burst_lines_left <= burst_lines_left - LineCntW'(burst_len);
      burst_addr       <= burst_addr + AXI_ADDR_W'({burst_len, LineShift'(0)});
    end
  end

  // ===========================================================================
  // Records and retirement order
  // ===========================================================================

  job_tag_t              rec_tag;
  job_tag_t              rec_tag_next;
  logic     [SLOT_W-1:0] rec_slot;
  logic                  rec_no_write;
  logic                  rec_req;
  logic                  rec_grant;

  logic                  uci_seen;
  logic                  uci_err;

  assign rec_slot = tag_slot(rec_tag);
  assign rec_tag_next = rec_grant ? tag_next(rec_tag) : rec_tag;
  assign record_rd.slot = rst_n ? tag_slot(rec_tag_next) : '0;
  assign status_rd.slot = rec_slot;
  assign rec_no_write = record_rd.fields.no_record;

  // The burst walker has moved past the job once its tag differs
  assign rec_req = record_full && uci_seen && (burst_tag != rec_tag) && (pending[rec_slot] == '0)
                   && (rec_no_write || slots.wb_done[rec_slot]
                       || (record_rd.fields.c == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_tag <= '0;
    end else begin
      rec_tag <= rec_tag_next;
    end
  end

  // UCI reports come one per job in job order, so the one taken while the
  // record walker waits is that of its own job
  assign uci_done.ready = rst_n && !uci_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uci_seen <= 1'b0;
      uci_err  <= 1'b0;
    end else if (rec_grant) begin
      uci_seen <= 1'b0;
      uci_err  <= 1'b0;
    end else if (uci_done.valid && uci_done.ready) begin
      uci_seen <= 1'b1;
      uci_err  <= uci_done.data.wr_err;
    end
  end

  // The report's tag is checked by the bound checker only
  logic [SEQ_W-1:0] unused_uci_job;
  assign unused_uci_job = uci_done.data.job;

  status_t rec_flags;

  always_comb begin
    rec_flags                 = status_rd.fields;
    rec_flags[FLAG_TB_CRC_OK] = rec_flags[FLAG_TB_CRC_OK] || rec_tb_crc_ok;
    rec_flags[FLAG_OUT_WR]    = rec_flags[FLAG_OUT_WR] || out_err[rec_slot];
    rec_flags[FLAG_ABORTED]   = rec_flags[FLAG_ABORTED] || slots.abort[rec_slot];
    rec_flags[FLAG_UCI_WR]    = rec_flags[FLAG_UCI_WR] || uci_err;
  end

  // ===========================================================================
  // Write issue
  // ===========================================================================

  issue_state_e                  issue_state;
  write_kind_e                   issue_kind;
  job_tag_t                      issue_job;
  logic         [    BurstW-1:0] issue_beats;
  logic         [    BurstW-1:0] issue_beat;
  logic         [AXI_DATA_W-1:0] header_q;
  logic                          pend_in_ready;
  logic                          pend_push;
  pending_t                      pend_in;
  logic         [    BurstW-1:0] rec_beats;
  logic         [AXI_DATA_W-1:0] header;
  logic                          w_fire;
  logic                          w_done;
  logic                          issue_final;
  logic         [AXI_STRB_W-1:0] issue_tail_strb;

  assign rec_beats = BurstW'(1 + ((32'(rec_cb_count) + 32'(LineBytes - 1)) >> LineShift));

  always_comb begin
    header         = '0;
    header[15:0]   = rec_flags;
    header[31:16]  = record_rd.fields.desc_index;
    header[39:32]  = 8'(rec_cb_count);
    header[47:40]  = rec_pass_count;
    header[55:48]  = rec_skip_count;
    header[95:64]  = record_rd.fields.user_tag;
    header[119:96] = record_rd.fields.tbs;
  end

  assign rec_grant = (issue_state == IS_IDLE) && rec_req && pend_in_ready;
  assign pay_grant = (issue_state == IS_IDLE) && !rec_grant && pay_req
                     && (pay_drop || pend_in_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state <= IS_IDLE;
      aw_valid    <= 1'b0;
    end else begin
      case (issue_state)
        IS_IDLE: begin
          if (rec_grant && !rec_no_write) begin
            issue_state <= IS_AW;
            aw_valid    <= 1'b1;
          end else if (pay_grant) begin
            issue_state <= pay_drop ? IS_DROP : IS_AW;
            aw_valid    <= !pay_drop;
          end
        end
        IS_AW: begin
          if (aw_ready) begin
            issue_state <= IS_W;
            aw_valid    <= 1'b0;
          end
        end
        IS_W: begin
          if (w_fire && w_last) begin
            issue_state <= IS_IDLE;
          end
        end
        IS_DROP: begin
          if (w_done) begin
            issue_state <= IS_IDLE;
          end
        end
        default: issue_state <= IS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rec_grant) begin
      issue_kind  <= WR_RECORD;
      issue_job   <= rec_tag;
      issue_beats <= rec_beats;
      aw_addr     <= {record_rd.fields.record_addr[AXI_ADDR_W-1:8], 8'h00};
      aw_len      <= AXI_LEN_W'(rec_beats - 1'b1);
      header_q    <= header;
    end else if (pay_grant) begin
      issue_kind  <= WR_PAYLOAD;
      issue_job   <= burst_tag;
      issue_beats <= burst_len;
      aw_addr     <= burst_addr;
      aw_len      <= AXI_LEN_W'(burst_len - 1'b1);
    end
  end

  // Strobes of the job's last line, the only one that can be partial
  always_ff @(posedge clk) begin
    if (pay_grant) begin
      issue_final     <= (burst_lines_left == LineCntW'(burst_len));
      issue_tail_strb <= (burst_tail == '0) ? '1 : ((AXI_STRB_W'(1) << burst_tail) - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_beat <= '0;
    end else if (rec_grant || pay_grant) begin
      issue_beat <= '0;
    end else if (w_fire || ((issue_state == IS_DROP) && line_out_valid)) begin
      issue_beat <= issue_beat + 1'b1;
    end
  end

  // W beats come from the line buffer or the record
  assign w_valid = (issue_state == IS_W) && ((issue_kind == WR_RECORD) || line_out_valid);
  assign w_last = (issue_beat == issue_beats - 1'b1);
  assign w_fire = w_valid && w_ready;
  assign w_done = (issue_state == IS_DROP) && line_out_valid && (issue_beat == issue_beats - 1'b1);
  assign rec_line_index = RECORD_LINE_W'(issue_beat - 1'b1);
  assign line_pop       = ((issue_state == IS_W) && (issue_kind == WR_PAYLOAD) && w_fire)
                          || ((issue_state == IS_DROP) && line_out_valid);

  always_comb begin
    if (issue_kind == WR_PAYLOAD) begin
      w_data = line_out;
      w_strb = (w_last && issue_final) ? issue_tail_strb : '1;
    end else begin
      w_data = (issue_beat == '0) ? header_q : rec_line;
      w_strb = '1;
    end
  end

  assign record_release = (rec_grant && rec_no_write)
                          || ((issue_state == IS_W) && (issue_kind == WR_RECORD) && w_fire && w_last);

  // ===========================================================================
  // Responses and retirement
  // ===========================================================================

  pending_t                             pend_out;
  logic                                 pend_out_valid;
  logic                                 pend_pop;
  logic                                 b_fire;
  logic     [$clog2(Outstanding+1)-1:0] unused_pend_count;

  assign pend_push = ((issue_state == IS_AW) && aw_ready) || (rec_grant && rec_no_write);

  always_comb begin
    pend_in      = '0;
    pend_in.kind = (rec_grant && rec_no_write) ? WR_NONE : issue_kind;
    pend_in.job  = (rec_grant && rec_no_write) ? rec_tag : issue_job;
  end

  alm_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(Outstanding)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_push),
      .in_ready (pend_in_ready),
      .in_data  (pend_in),
      .out_valid(pend_out_valid),
      .out_ready(pend_pop),
      .out_data (pend_out),
      .count    (unused_pend_count)
  );

  assign b_ready  = pend_out_valid && (pend_out.kind != WR_NONE);
  assign b_fire   = b_valid && b_ready;
  assign pend_pop = b_fire || (pend_out_valid && (pend_out.kind == WR_NONE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire.valid      <= 1'b0;
      retire.job        <= '0;
      retire.record_err <= 1'b0;
    end else begin
      retire.valid      <= pend_pop && (pend_out.kind != WR_PAYLOAD);
      retire.job        <= pend_out.job;
      retire.record_err <= b_fire && (pend_out.kind == WR_RECORD) && resp_error(b_resp);
    end
  end

  // Payload responses per slot. The count rises at grant rather than at the AW
  // handshake, so the record walker never sees zero while a burst waits for AW.
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    logic pend_inc;
    logic pend_dec;

    assign pend_inc = pay_grant && !pay_drop && (burst_slot == SLOT_W'(s));
    assign pend_dec = b_fire && (pend_out.kind == WR_PAYLOAD) && (tag_slot(
        pend_out.job
    ) == SLOT_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_err[s] <= 1'b0;
        pending[s] <= '0;
      end else begin
        if (burst_load && (burst_slot == SLOT_W'(s))) begin
          out_err[s] <= 1'b0;
        end else if (pend_dec && resp_error(b_resp)) begin
          out_err[s] <= 1'b1;
        end
        pending[s] <= pending[s] + PendingW'(pend_inc) - PendingW'(pend_dec);
      end
    end
  end

endmodule
