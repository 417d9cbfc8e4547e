// =============================================================================
// alm_fe_tb.sv : front-end chain with flat ports for cocotb
// =============================================================================

// The front-end units run in series between a flat AXI4-Stream input and two
// flat outputs, CB beats and UCI beats, with the UCI RE map tagging the
// descrambler's input. The testbench owns the job-slot table and the UCI
// store: it loads a packed alm_pkg::job_param_t and alm_pkg::uci_param_t into
// a slot and drives the ready, lap and abort bits of every slot directly. The
// ports are listed in the following table.
//
//   Port             Dir  Width             Meaning
//   ---------------  ---  ----------------  -------------------------------------
//   clk              in   1                 clock
//   rst_n            in   1                 synchronous reset, active low
//   s_axis_tdata     in   64                two layers: I, Q of the first in 31:0,
//                                           of the second in 63:32
//   s_axis_tuser     in   16                scales of the two layers, first in 7:0
//   s_axis_tlast     in   1                 last beat of the packet
//   s_axis_tvalid    in   1                 stream valid
//   s_axis_tready    out  1                 stream ready
//   slot_write       in   1                 load slot_param into slot slot_index
//   slot_index       in   3                 slot written
//   slot_param       in   JOB_PARAM_W       packed job_param_t, first field on top
//   slot_uci         in   UCI_PARAM_W       packed uci_param_t, written with slot_param
//   slot_ready       in   8                 per slot: job set up
//   slot_lap         in   8                 per slot: lap bit (job tag bit 3)
//   slot_abort       in   8                 per slot: abort mark
//   cb_valid         out  1                 CB beat valid
//   cb_ready         in   1                 CB beat ready
//   cb_data          out  CB_BEAT_W         packed cb_beat_t
//   cb_job           out  4                 job tag
//   cb_cb            out  8                 CB index within the job
//   cb_symbols       out  2                 symbols in the beat, 1 or 2
//   cb_symbol_index  out  20                index in the CB of the first symbol
//   cb_llr           out  128               LLR k of symbol s in bits
//                                           8(s*Qm+k)+7 : 8(s*Qm+k), unused zero
//   cb_first         out  1                 first beat of the CB
//   cb_last          out  1                 last beat of the CB
//   cb_skip          out  1                 CB skipped (abort seen at its start)
//   uci_valid        out  1                 UCI beat valid
//   uci_ready        in   1                 UCI beat ready
//   uci_job          out  4                 job tag
//   uci_cls          out  2                 class: 1 HARQ-ACK, 2 CSI1, 3 CSI2
//   uci_punct        out  1                 LLRs to HARQ-ACK, as many zeros to uci_cls
//   uci_count        out  5                 LLRs in the beat, from lane 0
//   uci_llr          out  128               LLR n in bits 8n+7 : 8n
//   flag_valid       out  1                 one-cycle pulse: flags raised for a job
//   flag_job         out  4                 job tag of the flags
//   flag_flags       out  16                status bits (INPUT_SHORT 2, INPUT_LONG 3)
//   done_valid       out  1                 one-cycle pulse: a job's packet has
//                                           been taken, padded or dropped to TLAST
//   done_job         out  4                 job tag of that packet
//   sym_valid        out  1                 layer demapper output valid (monitor)
//   sym_ready        out  1                 layer demapper output ready (monitor)
//   sym_job          out  4                 job tag of the symbol beat
//   sym_count        out  2                 symbols in the beat, 1 or 2
//   sym_scale        out  16                scale[0] in 7:0, scale[1] in 15:8
//   sym_pad          out  1                 padding beat after a short packet
//   sym_last         out  1                 last beat of the job
//   soft_valid       out  1                 soft demapper output valid (monitor)
//   soft_ready       out  1                 soft demapper output ready (monitor)
//   soft_job         out  4                 job tag of the LLR beat
//   soft_count       out  5                 LLRs in the beat
//   soft_lanes       out  128               LLR n in bits 8n+7 : 8n
//   soft_last        out  1                 last beat of the job
//
// JOB_PARAM_W is $bits(alm_pkg::job_param_t), UCI_PARAM_W is
// $bits(alm_pkg::uci_param_t) and CB_BEAT_W is $bits(alm_pkg::cb_beat_t).
// JOB_PARAM_W depends on P through the groups field. All three are also
// published as the parameters of the same names.
module alm_fe_tb
  import alm_pkg::*;
#(
    localparam int JOB_PARAM_W = $bits(job_param_t),
    localparam int UCI_PARAM_W = $bits(uci_param_t),
    localparam int CB_BEAT_W   = $bits(cb_beat_t)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [  AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [  AXIS_USER_W-1:0] s_axis_tuser,
    input  logic                     s_axis_tlast,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic                     slot_write,
    input  logic [       SLOT_W-1:0] slot_index,
    input  logic [  JOB_PARAM_W-1:0] slot_param,
    input  logic [  UCI_PARAM_W-1:0] slot_uci,
    input  logic [    JOB_SLOTS-1:0] slot_ready,
    input  logic [    JOB_SLOTS-1:0] slot_lap,
    input  logic [    JOB_SLOTS-1:0] slot_abort,
    output logic                     cb_valid,
    input  logic                     cb_ready,
    output logic [    CB_BEAT_W-1:0] cb_data,
    output logic [        SEQ_W-1:0] cb_job,
    output logic [         CB_W-1:0] cb_cb,
    output logic [              1:0] cb_symbols,
    output logic [          E_W-1:0] cb_symbol_index,
    output logic [FE_LLRS*LLR_W-1:0] cb_llr,
    output logic                     cb_first,
    output logic                     cb_last,
    output logic                     cb_skip,
    output logic                     uci_valid,
    input  logic                     uci_ready,
    output logic [        SEQ_W-1:0] uci_job,
    output logic [              1:0] uci_cls,
    output logic                     uci_punct,
    output logic [     FE_CNT_W-1:0] uci_count,
    output logic [FE_LLRS*LLR_W-1:0] uci_llr,
    output logic                     flag_valid,
    output logic [        SEQ_W-1:0] flag_job,
    output logic [     STATUS_W-1:0] flag_flags,
    output logic                     done_valid,
    output logic [        SEQ_W-1:0] done_job,
    output logic                     sym_valid,
    output logic                     sym_ready,
    output logic [        SEQ_W-1:0] sym_job,
    output logic [              1:0] sym_count,
    output logic [    2*SCALE_W-1:0] sym_scale,
    output logic                     sym_pad,
    output logic                     sym_last,
    output logic                     soft_valid,
    output logic                     soft_ready,
    output logic [        SEQ_W-1:0] soft_job,
    output logic [     FE_CNT_W-1:0] soft_count,
    output logic [FE_LLRS*LLR_W-1:0] soft_lanes,
    output logic                     soft_last
);

  alm_slot_if slots ();
  alm_slot_view_if slot_view ();
  alm_slot_rd_if #(.T(layer_demap_slot_t)) layer_demap_rd ();
  alm_slot_rd_if #(.T(soft_demap_slot_t)) soft_demap_rd ();
  alm_slot_rd_if #(.T(descrambler_slot_t)) descrambler_rd ();
  alm_slot_rd_if #(.T(cb_split_slot_t)) cb_split_rd ();
  alm_slot_rd_if #(.T(uci_param_t)) uci_rd ();
  alm_flag_if flag ();
  alm_packet_done_if packet_done ();
  alm_stream_if #(
      .T(sym_beat_t)
  ) sym (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(llr_beat_t)
  ) soft_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(uci_tag_t)
  ) uci_tag (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(llr_tag_beat_t)
  ) tagged_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(uci_beat_t)
  ) uci_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(llr_beat_t)
  ) plain_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(cb_beat_t)
  ) cb_stream (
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
      .param_we   (slot_write),
      .param_slot (slot_index),
      .param_data (slot_param),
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
  assign layer_demap_rd.fields = layer_demap_slot(slot_view.param[layer_demap_rd.slot]);
  assign soft_demap_rd.fields  = soft_demap_slot(slot_view.param[soft_demap_rd.slot]);
  assign descrambler_rd.fields = descrambler_slot(slot_view.param[descrambler_rd.slot]);
  assign cb_split_rd.fields    = cb_split_slot(slot_view.param[cb_split_rd.slot]);

  // UCI store
  uci_param_t uci_store[JOB_SLOTS];

  always_ff @(posedge clk) begin
    if (slot_write) begin
      uci_store[slot_index] <= uci_param_t'(slot_uci);
    end
  end

  assign uci_rd.fields = uci_store[uci_rd.slot];

  // ---------------------------------------------------------------------------
  // Front-end chain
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
      .flag         (flag),
      .packet_done  (packet_done),
      .sym_out      (sym)
  );

  alm_soft_demap u_soft_demap (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_rd  (soft_demap_rd),
      .slot_view(slot_view),
      .sym_in   (sym),
      .llr_out  (soft_llr)
  );

  alm_uci_map u_uci_map (
      .clk    (clk),
      .rst_n  (rst_n),
      .slots  (slots),
      .uci_rd (uci_rd),
      .tag_out(uci_tag)
  );

  alm_descrambler u_descrambler (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .slot_rd  (descrambler_rd),
      .slot_view(slot_view),
      .llr_in   (soft_llr),
      .tag_in   (uci_tag),
      .llr_out  (tagged_llr)
  );

  alm_uci_demux u_uci_demux (
      .clk    (clk),
      .rst_n  (rst_n),
      .llr_in (tagged_llr),
      .sch_out(plain_llr),
      .uci_out(uci_stream)
  );

  alm_cb_split u_cb_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .slot_rd  (cb_split_rd),
      .slot_view(slot_view),
      .llr_in   (plain_llr),
      .cb_out   (cb_stream)
  );

  // ---------------------------------------------------------------------------
  // Flat outputs
  // ---------------------------------------------------------------------------

  assign cb_valid         = cb_stream.valid;
  assign cb_stream.ready  = cb_ready;
  assign cb_data          = cb_stream.data;
  assign cb_job           = cb_stream.data.job;
  assign cb_cb            = cb_stream.data.cb;
  assign cb_symbols       = cb_stream.data.symbols;
  assign cb_symbol_index  = cb_stream.data.symbol_index;
  assign cb_llr           = cb_stream.data.llr;
  assign cb_first         = cb_stream.data.first;
  assign cb_last          = cb_stream.data.last;
  assign cb_skip          = cb_stream.data.skip;

  assign uci_valid        = uci_stream.valid;
  assign uci_stream.ready = uci_ready;
  assign uci_job          = uci_stream.data.job;
  assign uci_cls          = uci_stream.data.cls;
  assign uci_punct        = uci_stream.data.punct;
  assign uci_count        = uci_stream.data.count;
  assign uci_llr          = uci_stream.data.llr;

  assign flag_valid       = flag.valid;
  assign flag_job         = flag.job;
  assign flag_flags       = flag.flags;
  assign done_valid       = packet_done.valid;
  assign done_job         = packet_done.job;

  assign sym_valid        = sym.valid;
  assign sym_ready        = sym.ready;
  assign sym_job          = sym.data.job;
  assign sym_count        = sym.data.count;
  assign sym_scale        = sym.data.scale;
  assign sym_pad          = sym.data.pad;
  assign sym_last         = sym.data.last;

  assign soft_valid       = soft_llr.valid;
  assign soft_ready       = soft_llr.ready;
  assign soft_job         = soft_llr.data.job;
  assign soft_count       = soft_llr.data.count;
  assign soft_lanes       = soft_llr.data.llr;
  assign soft_last        = soft_llr.data.last;

endmodule
