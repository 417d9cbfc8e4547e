// =============================================================================
// alm_tp_deprecode.sv : transform deprecoder between the two demappers
// =============================================================================

module alm_tp_deprecode
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_rd_if.reader    slot_rd,
          alm_slot_view_if.monitor slot_view,
          alm_stream_if.sink       sym_in,
          alm_stream_if.source     sym_out,
          alm_flag_if.source       flag
);

  // ===========================================================================
  // Connections
  // ===========================================================================

  logic                                             tp_idle;
  logic                                             all_free;
  logic                                             bypass_valid;
  sym_beat_t                                        bypass_data;
  logic                                             bypass_ready;
  logic                                             claim_ok;
  logic            [   TP_BUF_W-1:0]                claim_buffer;
  logic                                             claim;
  logic                                             write_valid;
  logic            [   TP_BUF_W-1:0]                write_buffer;
  logic            [  TP_BANK_W-1:0]                write_bank;
  logic            [  TP_ADDR_W-1:0]                write_addr;
  tp_point_t                                        write_data;
  logic                                             close;
  job_tag_t                                         close_job;
  logic            [  TP_SIZE_W-1:0]                close_size;
  tp_size_fields_t                                  close_fields;
  logic            [    SCALE_W-1:0]                close_scale;
  logic            [TP_FACTOR_W-1:0]                close_factor;
  logic                                             close_pad;
  logic                                             close_last;
  logic                                             engine_start;
  logic            [  TP_SIZE_W-1:0]                engine_size;
  logic                                             engine_busy;
  logic                                             engine_done;
  logic                                             engine_done_sat;
  logic            [   TP_BANKS-1:0]                engine_rd_en;
  logic            [   TP_BANKS-1:0][TP_ADDR_W-1:0] engine_rd_addr;
  tp_point_t       [   TP_BANKS-1:0]                engine_rd_data;
  logic            [   TP_BANKS-1:0]                engine_wr_en;
  logic            [   TP_BANKS-1:0][TP_ADDR_W-1:0] engine_wr_addr;
  tp_point_t       [   TP_BANKS-1:0]                engine_wr_data;
  logic                                             ready_ok;
  logic            [   TP_BUF_W-1:0]                ready_buffer;
  job_tag_t                                         ready_job;
  tp_size_fields_t                                  ready_fields;
  logic            [    SCALE_W-1:0]                ready_scale;
  logic            [TP_FACTOR_W-1:0]                ready_factor;
  logic                                             ready_pad;
  logic                                             ready_last;
  logic                                             ready_sat;
  logic                                             out_claim;
  logic                                             out_release;
  logic            [   TP_BUF_W-1:0]                release_buffer;
  logic                                             read_valid;
  logic            [   TP_BUF_W-1:0]                read_buffer;
  logic            [  TP_BANK_W-1:0]                read_bank;
  logic            [  TP_ADDR_W-1:0]                read_addr;
  tp_point_t                                        read_data;

  // ===========================================================================
  // Input side
  // ===========================================================================

  alm_tp_input u_input (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_rd     (slot_rd),
      .sym_in      (sym_in),
      .tp_idle     (tp_idle),
      .bypass_valid(bypass_valid),
      .bypass_data (bypass_data),
      .bypass_ready(bypass_ready),
      .claim_ok    (claim_ok),
      .claim_buffer(claim_buffer),
      .claim       (claim),
      .write_valid (write_valid),
      .write_buffer(write_buffer),
      .write_bank  (write_bank),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .close       (close),
      .close_job   (close_job),
      .close_size  (close_size),
      .close_fields(close_fields),
      .close_scale (close_scale),
      .close_factor(close_factor),
      .close_pad   (close_pad),
      .close_last  (close_last)
  );

  // ===========================================================================
  // Symbol buffers
  // ===========================================================================

  alm_tp_buffers u_buffers (
      .clk            (clk),
      .rst_n          (rst_n),
      .claim_ok       (claim_ok),
      .claim_buffer   (claim_buffer),
      .claim          (claim),
      .write_valid    (write_valid),
      .write_buffer   (write_buffer),
      .write_bank     (write_bank),
      .write_addr     (write_addr),
      .write_data     (write_data),
      .close          (close),
      .close_job      (close_job),
      .close_size     (close_size),
      .close_fields   (close_fields),
      .close_scale    (close_scale),
      .close_factor   (close_factor),
      .close_pad      (close_pad),
      .close_last     (close_last),
      .engine_start   (engine_start),
      .engine_size    (engine_size),
      .engine_busy    (engine_busy),
      .engine_done    (engine_done),
      .engine_done_sat(engine_done_sat),
      .engine_rd_en   (engine_rd_en),
      .engine_rd_addr (engine_rd_addr),
      .engine_rd_data (engine_rd_data),
      .engine_wr_en   (engine_wr_en),
      .engine_wr_addr (engine_wr_addr),
      .engine_wr_data (engine_wr_data),
      .ready_ok       (ready_ok),
      .ready_buffer   (ready_buffer),
      .ready_job      (ready_job),
      .ready_fields   (ready_fields),
      .ready_scale    (ready_scale),
      .ready_factor   (ready_factor),
      .ready_pad      (ready_pad),
      .ready_last     (ready_last),
      .ready_sat      (ready_sat),
      .out_claim      (out_claim),
      .out_release    (out_release),
      .release_buffer (release_buffer),
      .read_valid     (read_valid),
      .read_buffer    (read_buffer),
      .read_bank      (read_bank),
      .read_addr      (read_addr),
      .read_data      (read_data),
      .all_free       (all_free)
  );

  // ===========================================================================
  // Engine
  // ===========================================================================

  alm_tp_engine u_engine (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (engine_start),
      .start_size(engine_size),
      .busy      (engine_busy),
      .done      (engine_done),
      .done_sat  (engine_done_sat),
      .rd_en     (engine_rd_en),
      .rd_addr   (engine_rd_addr),
      .rd_data   (engine_rd_data),
      .wr_en     (engine_wr_en),
      .wr_addr   (engine_wr_addr),
      .wr_data   (engine_wr_data)
  );

  // ===========================================================================
  // Output side
  // ===========================================================================

  alm_tp_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .bypass_valid  (bypass_valid),
      .bypass_data   (bypass_data),
      .bypass_ready  (bypass_ready),
      .ready_ok      (ready_ok),
      .ready_buffer  (ready_buffer),
      .ready_job     (ready_job),
      .ready_fields  (ready_fields),
      .ready_scale   (ready_scale),
      .ready_factor  (ready_factor),
      .ready_pad     (ready_pad),
      .ready_last    (ready_last),
      .ready_sat     (ready_sat),
      .out_claim     (out_claim),
      .out_release   (out_release),
      .release_buffer(release_buffer),
      .read_valid    (read_valid),
      .read_buffer   (read_buffer),
      .read_bank     (read_bank),
      .read_addr     (read_addr),
      .read_data     (read_data),
      .all_free      (all_free),
      .tp_idle       (tp_idle),
      .sym_out       (sym_out),
      .flag          (flag)
  );

endmodule
