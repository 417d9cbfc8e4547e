// =============================================================================
// alm_desc_fetch.sv : descriptor ring fetch and halt handling
// =============================================================================

module alm_desc_fetch
  import alm_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // registers
    input  logic                                    enable,
    input  logic                                    resume,
    input  logic                                    skip,
    input  logic                [   AXI_ADDR_W-1:7] ring_base,
    input  logic                [             15:0] ring_size,
    input  logic                [             15:0] ring_tail,
    input  logic                [             15:0] ring_head,
    output logic                                    head_load,
    output logic                [             15:0] head_value,
    output logic                                    head_locked,
    input  logic                [       CLIP_W-1:0] llr_clip,
    input  logic                [     OFFSET_W-1:0] ms_offset,
    output logic                                    halted,
    output logic                                    reading,
    output logic                                    desc_error,
    // slot allocation
    input  logic                                    slot_free,
    output logic                                    alloc,
    output logic                [             15:0] alloc_index,
    // descriptor reads
           alm_axi_rd_if.master                     desc_rd,
    // fetched descriptor to setup
    output logic                                    desc_valid,
    input  logic                                    desc_ready,
    output logic                [DESC_WORDS*32-1:0] desc_words,
    output logic                [             15:0] desc_index,
    output logic                                    desc_skip,
    output logic                [       CLIP_W-1:0] desc_llr_clip,
    output logic                [     OFFSET_W-1:0] desc_ms_offset
);

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_ADDR,
    FETCH_DATA,
    FETCH_DONE
  } fetch_state_t;

  fetch_state_t                          state;
  logic         [                  15:0] fetch_index;
  logic         [                  15:0] next_index;
  logic         [$clog2(DESC_BEATS)-1:0] beat;
  logic                                  read_error;
  logic                                  start;
  logic         [                  15:0] head_plus_one;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // A read is issued only into an empty staging register, so R is never held.
  assign head_plus_one = ring_head + 1'b1;
  assign start = (state == FETCH_IDLE) && enable && !halted && (ring_head != ring_tail)
      && (ring_size != '0) && slot_free && !desc_valid;

  assign desc_rd.ar_len = AXI_LEN_W'(DESC_BEATS - 1);
  assign desc_rd.r_ready = (state == FETCH_DATA);
  assign desc_rd.ar_valid = (state == FETCH_ADDR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= FETCH_IDLE;
      halted     <= 1'b0;
      beat       <= '0;
      read_error <= 1'b0;
    end else begin
      unique case (state)
        FETCH_IDLE: begin
          if (start) begin
            state <= FETCH_ADDR;
          end
        end
        FETCH_ADDR: begin
          if (desc_rd.ar_ready) begin
            state      <= FETCH_DATA;
            beat       <= '0;
            read_error <= 1'b0;
          end
        end
        FETCH_DATA: begin
          if (desc_rd.r_valid) begin
            beat <= beat + 1'b1;
            if (resp_error(desc_rd.r_resp)) begin
              read_error <= 1'b1;
            end
            if (desc_rd.r_last) begin
              state <= FETCH_DONE;
            end
          end
        end
        FETCH_DONE: begin
          state <= FETCH_IDLE;
          if (read_error) begin
            halted <= 1'b1;
          end
        end
        default: state <= FETCH_IDLE;
      endcase

      // Commands only act while halted
      if (halted && (resume || skip)) begin
        halted <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fetch_index     <= ring_head;
      next_index      <= (head_plus_one == ring_size) ? '0 : head_plus_one;
      desc_rd.ar_addr <= {ring_base, 7'd0} + AXI_ADDR_W'({ring_head, 7'd0});
    end
  end

  assign head_locked = (state != FETCH_IDLE);
  assign reading     = (state != FETCH_IDLE);

  // ---------------------------------------------------------------------------
  // Completion and write-off
  // ---------------------------------------------------------------------------

  // The read completes in the cycle after its last beat, which keeps the
  // response path out of the slot and ring-head logic.
  logic complete_ok;
  logic write_off;

  assign complete_ok = (state == FETCH_DONE) && !read_error;
  assign write_off = halted && skip;
  assign desc_error = (state == FETCH_DONE) && read_error;
  assign alloc = complete_ok || write_off;
  assign alloc_index = complete_ok ? fetch_index : ring_head;
  assign head_load = alloc;
  assign head_value  = complete_ok ? next_index : ((head_plus_one == ring_size) ? '0 : head_plus_one);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
    end else if (alloc) begin
      desc_valid <= 1'b1;
    end else if (desc_ready) begin
      desc_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_rd.r_valid && desc_rd.r_ready) begin
      desc_words[AXI_DATA_W*beat+:AXI_DATA_W] <= desc_rd.r_data;
    end
    if (alloc) begin
      desc_index     <= alloc_index;
      desc_skip      <= write_off;
      desc_llr_clip  <= llr_clip;
      desc_ms_offset <= ms_offset;
    end
  end

endmodule
