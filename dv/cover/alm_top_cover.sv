// =============================================================================
// alm_top_cover.sv : job-level cover points of the decode path and UCI
// =============================================================================

// The coverage data merge the points of one source line over every instance
// and generate pass, so each point is written out on a line of its own.
module alm_top_cover
  import alm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 retire_valid,
    input job_tag_t             retire_job,
    input logic [JOB_SLOTS-1:0] ready,
    input logic [JOB_SLOTS-1:0] lap,
    input logic [JOB_SLOTS-1:0] wb_done,
    input job_param_t           param      [JOB_SLOTS],
    input logic                 fill_req,
    input job_tag_t             fill_job,
    input logic                 tag_take,
    input uci_tag_t             tag,
    input logic                 map_accept,
    input uci_param_t           map_entry
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ---------------------------------------------------------------------------
  // Retired jobs that passed the parameter checks
  // ---------------------------------------------------------------------------

  job_param_t job;
  logic       decoded;
  logic       lbrm;
  logic [8:0] zc;

  assign job     = param[tag_slot(retire_job)];
  assign decoded = retire_valid && !job.param_err && !job.no_record && (job.c != '0);
  assign lbrm    = job.tbs_lbrm != '0;
  assign zc      = 9'(job.zc);

  // ---------------------------------------------------------------------------
  // A fill held for an earlier job's write-back on the same context
  // ---------------------------------------------------------------------------

  logic fill_waits;

  always_comb begin
    job_tag_t   tag;
    logic [SLOT_W-1:0] fill_slot;
    fill_slot  = tag_slot(fill_job);
    fill_waits = 1'b0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      tag = {lap[s], SLOT_W'(s)};
      if (ready[s] && !wb_done[s] && (param[s].c != '0)
          && (param[s].ctx == param[fill_slot].ctx)
          && (job_tag_t'(fill_job - tag) != '0)
          && (job_tag_t'(fill_job - tag) < job_tag_t'(JOB_SLOTS))) begin
        fill_waits = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // UCI jobs in the order the map takes them
  // ---------------------------------------------------------------------------

  logic       uci_job;
  logic       plain_job;
  logic [1:0] uci_history;

  assign uci_job   = map_accept && !map_entry.reject &&  map_entry.uci_en;
  assign plain_job = map_accept && !map_entry.reject && !map_entry.uci_en;

  // Bit 0 is the last job taken, bit 1 the one before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uci_history <= '0;
    end else if (uci_job || plain_job) begin
      uci_history <= {uci_history[0], uci_job};
    end
  end

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Modulation and layers
  // ---------------------------------------------------------------------------

  c_qpsk_1_layer    : cover property (decoded && job.qm == 4'd2 && job.layers_minus_1 == 2'd0);
  c_qpsk_2_layers   : cover property (decoded && job.qm == 4'd2 && job.layers_minus_1 == 2'd1);
  c_qpsk_3_layers   : cover property (decoded && job.qm == 4'd2 && job.layers_minus_1 == 2'd2);
  c_qpsk_4_layers   : cover property (decoded && job.qm == 4'd2 && job.layers_minus_1 == 2'd3);
  c_16qam_1_layer   : cover property (decoded && job.qm == 4'd4 && job.layers_minus_1 == 2'd0);
  c_16qam_2_layers  : cover property (decoded && job.qm == 4'd4 && job.layers_minus_1 == 2'd1);
  c_16qam_3_layers  : cover property (decoded && job.qm == 4'd4 && job.layers_minus_1 == 2'd2);
  c_16qam_4_layers  : cover property (decoded && job.qm == 4'd4 && job.layers_minus_1 == 2'd3);
  c_64qam_1_layer   : cover property (decoded && job.qm == 4'd6 && job.layers_minus_1 == 2'd0);
  c_64qam_2_layers  : cover property (decoded && job.qm == 4'd6 && job.layers_minus_1 == 2'd1);
  c_64qam_3_layers  : cover property (decoded && job.qm == 4'd6 && job.layers_minus_1 == 2'd2);
  c_64qam_4_layers  : cover property (decoded && job.qm == 4'd6 && job.layers_minus_1 == 2'd3);
  c_256qam_1_layer  : cover property (decoded && job.qm == 4'd8 && job.layers_minus_1 == 2'd0);
  c_256qam_2_layers : cover property (decoded && job.qm == 4'd8 && job.layers_minus_1 == 2'd1);
  c_256qam_3_layers : cover property (decoded && job.qm == 4'd8 && job.layers_minus_1 == 2'd2);
  c_256qam_4_layers : cover property (decoded && job.qm == 4'd8 && job.layers_minus_1 == 2'd3);

  // ---------------------------------------------------------------------------
  // Base graph and lifting size
  // ---------------------------------------------------------------------------

  // The smallest usable Zc of graph 2 is 3, because K = 10 Zc must hold the 24
  // bits of the smallest TB with its CRC16

  c_bg1_zc_2        : cover property (decoded && !job.bg2 && zc == 9'd2);
  c_bg1_zc_384      : cover property (decoded && !job.bg2 && zc == 9'd384);
  c_bg1_set_0       : cover property (decoded && !job.bg2 && job.i_ls == 3'd0);
  c_bg1_set_1       : cover property (decoded && !job.bg2 && job.i_ls == 3'd1);
  c_bg1_set_2       : cover property (decoded && !job.bg2 && job.i_ls == 3'd2);
  c_bg1_set_3       : cover property (decoded && !job.bg2 && job.i_ls == 3'd3);
  c_bg1_set_4       : cover property (decoded && !job.bg2 && job.i_ls == 3'd4);
  c_bg1_set_5       : cover property (decoded && !job.bg2 && job.i_ls == 3'd5);
  c_bg1_set_6       : cover property (decoded && !job.bg2 && job.i_ls == 3'd6);
  c_bg1_set_7       : cover property (decoded && !job.bg2 && job.i_ls == 3'd7);
  c_bg2_zc_3        : cover property (decoded &&  job.bg2 && zc == 9'd3);
  c_bg2_zc_384      : cover property (decoded &&  job.bg2 && zc == 9'd384);
  c_bg2_set_0       : cover property (decoded &&  job.bg2 && job.i_ls == 3'd0);
  c_bg2_set_1       : cover property (decoded &&  job.bg2 && job.i_ls == 3'd1);
  c_bg2_set_2       : cover property (decoded &&  job.bg2 && job.i_ls == 3'd2);
  c_bg2_set_3       : cover property (decoded &&  job.bg2 && job.i_ls == 3'd3);
  c_bg2_set_4       : cover property (decoded &&  job.bg2 && job.i_ls == 3'd4);
  c_bg2_set_5       : cover property (decoded &&  job.bg2 && job.i_ls == 3'd5);
  c_bg2_set_6       : cover property (decoded &&  job.bg2 && job.i_ls == 3'd6);
  c_bg2_set_7       : cover property (decoded &&  job.bg2 && job.i_ls == 3'd7);

  // ---------------------------------------------------------------------------
  // Redundancy version, limited buffer and repetition
  // ---------------------------------------------------------------------------

  c_rv0_full        : cover property (decoded && job.rv == 2'd0 && !lbrm);
  c_rv1_full        : cover property (decoded && job.rv == 2'd1 && !lbrm);
  c_rv2_full        : cover property (decoded && job.rv == 2'd2 && !lbrm);
  c_rv3_full        : cover property (decoded && job.rv == 2'd3 && !lbrm);
  c_rv0_lbrm        : cover property (decoded && job.rv == 2'd0 &&  lbrm);
  c_rv1_lbrm        : cover property (decoded && job.rv == 2'd1 &&  lbrm);
  c_rv2_lbrm        : cover property (decoded && job.rv == 2'd2 &&  lbrm);
  c_rv3_lbrm        : cover property (decoded && job.rv == 2'd3 &&  lbrm);
  c_repetition      : cover property (decoded && 32'(job.e1) > 32'(job.ncb_free));

  // ---------------------------------------------------------------------------
  // Payload and HARQ ordering
  // ---------------------------------------------------------------------------

  // The first CB boundary falls inside a 64-bit payload beat
  c_cb_in_beat      : cover property (decoded && job.c > CB_CNT_W'(1)
                                      && (job.k_prime - K_W'(24)) % K_W'(64) != '0);
  c_fill_waits      : cover property (fill_req && fill_waits);

  // ---------------------------------------------------------------------------
  // RE classes and puncturing
  // ---------------------------------------------------------------------------

  c_re_sch          : cover property (tag_take && !tag.punct && tag.cls == UCI_CLASS_SCH);
  c_re_ack          : cover property (tag_take && !tag.punct && tag.cls == UCI_CLASS_ACK);
  c_re_csi1         : cover property (tag_take && !tag.punct && tag.cls == UCI_CLASS_CSI1);
  c_re_csi2         : cover property (tag_take && !tag.punct && tag.cls == UCI_CLASS_CSI2);
  c_punct_sch_re    : cover property (tag_take &&  tag.punct && tag.cls == UCI_CLASS_SCH);
  c_punct_csi2_re   : cover property (tag_take &&  tag.punct && tag.cls == UCI_CLASS_CSI2);

  // ---------------------------------------------------------------------------
  // Placeholder kinds on each modulation
  // ---------------------------------------------------------------------------

  c_kind_one_qpsk   : cover property (tag_take && tag.kind == UCI_KIND_ONE && tag.qm == 4'd2);
  c_kind_one_16qam  : cover property (tag_take && tag.kind == UCI_KIND_ONE && tag.qm == 4'd4);
  c_kind_one_64qam  : cover property (tag_take && tag.kind == UCI_KIND_ONE && tag.qm == 4'd6);
  c_kind_one_256qam : cover property (tag_take && tag.kind == UCI_KIND_ONE && tag.qm == 4'd8);
  c_kind_two_qpsk   : cover property (tag_take && tag.kind == UCI_KIND_TWO && tag.qm == 4'd2);
  c_kind_two_16qam  : cover property (tag_take && tag.kind == UCI_KIND_TWO && tag.qm == 4'd4);
  c_kind_two_64qam  : cover property (tag_take && tag.kind == UCI_KIND_TWO && tag.qm == 4'd6);
  c_kind_two_256qam : cover property (tag_take && tag.kind == UCI_KIND_TWO && tag.qm == 4'd8);

  // ---------------------------------------------------------------------------
  // Hopping and job mix
  // ---------------------------------------------------------------------------

  c_uci_fh_off      : cover property (uci_job && !map_entry.fh);
  c_uci_fh_on       : cover property (uci_job &&  map_entry.fh);
  c_plain_among_uci : cover property (uci_job && uci_history == 2'b10);

  // verilog_format: on

endmodule

bind alm_top alm_top_cover u_alm_top_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .retire_valid(retire.valid),
    .retire_job  (retire.job),
    .ready       (slots.ready),
    .lap         (slots.lap),
    .wb_done     (slots.wb_done),
    .param       (slot_view.param),
    .fill_req    (harq.fill_req),
    .fill_job    (harq.fill_job),
    .tag_take    (uci_tag.valid && uci_tag.ready),
    .tag         (uci_tag.data),
    .map_accept  (u_uci_map.accept),
    .map_entry   (u_uci_map.entry)
);
