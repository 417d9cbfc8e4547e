// =============================================================================
// alm_uci_map_tb.sv : UCI RE map alone with flat ports for cocotb
// =============================================================================

// The testbench stands in for job control. It writes packed uci_param_t
// entries into a store of its own, one slot at a time, and drives the slot
// levels directly. The ports are listed in the following table.
//
//   Port          Dir  Width        Meaning
//   ------------  ---  -----------  ------------------------------------------
//   clk           in   1            clock
//   rst_n         in   1            synchronous reset, active low
//   uci_write     in   1            load uci_entry into slot uci_slot
//   uci_slot      in   3            slot written
//   uci_entry     in   UCI_PARAM_W  packed uci_param_t, first field on top
//   slot_ready    in   8            per slot: job set up
//   slot_lap      in   8            per slot: lap bit (job tag bit 3)
//   tag_valid     out  1            tag valid
//   tag_ready     in   1            tag ready
//   tag_job       out  4            job tag
//   tag_cls       out  2            class: 0 UL-SCH, 1 ACK, 2 CSI1, 3 CSI2
//   tag_punct     out  1            punctured beat
//   tag_kind      out  2            placeholder kind
//   tag_qm        out  4            Qm of the job
//   tag_sch_last  out  1            last UL-SCH beat of the job
//   tag_last      out  1            last beat of the job
//
// UCI_PARAM_W is $bits(alm_pkg::uci_param_t).
module alm_uci_map_tb
  import alm_pkg::*;
#(
    localparam int UCI_PARAM_W = $bits(uci_param_t)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   uci_write,
    input  logic [     SLOT_W-1:0] uci_slot,
    input  logic [UCI_PARAM_W-1:0] uci_entry,
    input  logic [  JOB_SLOTS-1:0] slot_ready,
    input  logic [  JOB_SLOTS-1:0] slot_lap,
    output logic                   tag_valid,
    input  logic                   tag_ready,
    output logic [      SEQ_W-1:0] tag_job,
    output logic [            1:0] tag_cls,
    output logic                   tag_punct,
    output logic [            1:0] tag_kind,
    output logic [            3:0] tag_qm,
    output logic                   tag_sch_last,
    output logic                   tag_last
);

  alm_slot_if slots ();
  alm_slot_rd_if #(.T(uci_param_t)) uci_rd ();
  alm_stream_if #(
      .T(uci_tag_t)
  ) tag_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // UCI store
  // ---------------------------------------------------------------------------

  uci_param_t store[JOB_SLOTS];

  always_ff @(posedge clk) begin
    if (uci_write) begin
      store[uci_slot] <= uci_param_t'(uci_entry);
    end
  end

  assign uci_rd.fields = store[uci_rd.slot];

  assign slots.ready   = slot_ready;
  assign slots.lap     = slot_lap;
  assign slots.abort   = '0;
  assign slots.wb_done = '0;

  // ---------------------------------------------------------------------------
  // Map
  // ---------------------------------------------------------------------------

  alm_uci_map u_uci_map (
      .clk    (clk),
      .rst_n  (rst_n),
      .slots  (slots),
      .uci_rd (uci_rd),
      .tag_out(tag_out)
  );

  assign tag_valid     = tag_out.valid;
  assign tag_out.ready = tag_ready;
  assign tag_job       = tag_out.data.job;
  assign tag_cls       = tag_out.data.cls;
  assign tag_punct     = tag_out.data.punct;
  assign tag_kind      = tag_out.data.kind;
  assign tag_qm        = tag_out.data.qm;
  assign tag_sch_last  = tag_out.data.sch_last;
  assign tag_last      = tag_out.data.last;

endmodule
