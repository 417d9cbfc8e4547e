// =============================================================================
// alm_ldpc_check_lane.sv : offset min-sum check node of one lane
// =============================================================================

module alm_ldpc_check_lane
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [OFFSET_W-1:0] ms_offset,

    // read phase
    input  logic                      old_load,
    input  check_msg_t                old_word,
    input  logic       [   POS_W-1:0] old_position,
    input  logic                      old_zero,
    input  logic                      track_valid,
    input  logic                      track_first,
    input  logic       [   POS_W-1:0] track_position,
    input  logic       [   APP_W-1:0] posterior,
    output logic       [Q_LANE_W-1:0] q_word,

    // message formation after the last edge of a layer
    input  logic       form,
    output check_msg_t new_word,

    // write phase
    input  logic                update_valid,
    input  logic                update_first,
    input  logic [   POS_W-1:0] update_position,
    input  logic [Q_LANE_W-1:0] q_read,
    output logic [   APP_W-1:0] posterior_new,
    output logic                sign_changed,
    output logic                parity
);

  // ---------------------------------------------------------------------------
  // Message expansion
  // ---------------------------------------------------------------------------

  function automatic logic pick_sign(logic [MAX_DEGREE-1:0] negative, logic [POS_W-1:0] position);
    return (position < POS_W'(MAX_DEGREE)) ? negative[position] : 1'b0;
  endfunction

  function automatic logic signed [R_W-1:0] expand(check_msg_t word, logic [POS_W-1:0] position);
    logic signed [R_W-1:0] magnitude;
    magnitude = (word.index == position) ? R_W'(word.mag2) : R_W'(word.mag1);
    return pick_sign(word.negative, position) ? -magnitude : magnitude;
  endfunction

  function automatic logic [C2V_W-1:0] offset_magnitude(logic [MAG_W-1:0] minimum,
                                                        logic [OFFSET_W-1:0] offset);
    logic [MAG_W:0] reduced;
    reduced = {1'b0, minimum} - {{(MAG_W + 1 - OFFSET_W) {1'b0}}, offset};
    if (reduced[MAG_W]) begin
      return '0;
    end else if (reduced[MAG_W-1:0] > MAG_W'(C2V_MAX)) begin
      return C2V_MAX;
    end
    return reduced[C2V_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Old message
  // ---------------------------------------------------------------------------

  check_msg_t old_msg;
  logic signed [R_W-1:0] r_old;

  always_ff @(posedge clk) begin
    if (old_load) begin
      old_msg <= old_word;
    end
  end

  always_ff @(posedge clk) begin
    r_old <= old_zero ? '0 : expand(old_msg, old_position);
  end

  // ---------------------------------------------------------------------------
  // Q and minimum tracking
  // ---------------------------------------------------------------------------

  logic signed [Q_W-1:0] q;
  logic [Q_W-1:0] q_abs;
  logic [MAG_W-1:0] q_mag;
  logic q_negative;

  logic [MAG_W-1:0] min1;
  logic [MAG_W-1:0] min2;
  logic [POS_W-1:0] min_index;
  logic sign_parity;
  logic [MAX_DEGREE-1:0] q_signs;

  assign q          = $signed({posterior[APP_W-1], posterior}) - Q_W'(r_old);
  assign q_negative = q[Q_W-1];
  assign q_abs      = q_negative ? Q_W'(-q) : q;
  assign q_mag      = (q_abs > Q_W'(MAG_MAX)) ? MAG_MAX : q_abs[MAG_W-1:0];

  // A tie with min1 lands in min2, so min2 equals min1 on a tie
  always_ff @(posedge clk) begin
    if (track_valid) begin
      q_signs[track_position] <= q_negative;
      if (track_first) begin
        min1        <= q_mag;
        min2        <= MAG_MAX;
        min_index   <= track_position;
        sign_parity <= q_negative;
      end else begin
        sign_parity <= sign_parity ^ q_negative;
        if (q_mag < min1) begin
          min1      <= q_mag;
          min2      <= min1;
          min_index <= track_position;
        end else if (q_mag < min2) begin
          min2 <= q_mag;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    q_word <= {posterior[APP_W-1], q};
  end

  // ---------------------------------------------------------------------------
  // New message
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (form) begin
      new_word.mag1     <= offset_magnitude(min1, ms_offset);
      new_word.mag2     <= offset_magnitude(min2, ms_offset);
      new_word.index    <= min_index;
      new_word.negative <= q_signs ^ {MAX_DEGREE{sign_parity}};
    end
  end

  // ---------------------------------------------------------------------------
  // Posterior update
  // ---------------------------------------------------------------------------

  logic signed [  Q_W-1:0] q_stored;
  logic                    old_negative;
  logic        [C2V_W-1:0] new_magnitude;
  logic                    new_negative;
  logic signed [    Q_W:0] sum_up;
  logic signed [    Q_W:0] sum_down;
  logic        [APP_W-1:0] saturated_up;
  logic        [APP_W-1:0] saturated_down;
  logic        [APP_W-1:0] saturated;
  logic signed [    Q_W:0] magnitude_wide;

  function automatic logic [APP_W-1:0] saturate(logic signed [Q_W:0] value);
    if (value > (Q_W + 1)'(APP_MAX)) begin
      return APP_MAX;
    end else if (value < -(Q_W + 1)'(APP_MAX)) begin
      return -APP_MAX;
    end
    return value[APP_W-1:0];
  endfunction

  // Both signs of the message are added at once and the sign bit selects the
  // result, which keeps the position decode off the adder path.
  assign q_stored       = $signed(q_read[Q_W-1:0]);
  assign old_negative   = q_read[Q_W];
  assign new_magnitude  = (new_word.index == update_position) ? new_word.mag2 : new_word.mag1;
  assign new_negative   = pick_sign(new_word.negative, update_position);
  assign magnitude_wide = (Q_W + 1)'(new_magnitude);
  assign sum_up         = (Q_W + 1)'(q_stored) + magnitude_wide;
  assign sum_down       = (Q_W + 1)'(q_stored) - magnitude_wide;
  assign saturated_up   = saturate(sum_up);
  assign saturated_down = saturate(sum_down);
  assign saturated      = new_negative ? saturated_down : saturated_up;

  always_ff @(posedge clk) begin
    if (update_valid) begin
      posterior_new <= saturated;
      sign_changed  <= saturated[APP_W-1] != old_negative;
      parity        <= update_first ? saturated[APP_W-1] : parity ^ saturated[APP_W-1];
    end
  end

  logic unused_reset;
  assign unused_reset = rst_n;

endmodule
