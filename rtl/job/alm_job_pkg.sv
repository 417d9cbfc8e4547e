// =============================================================================
// alm_job_pkg.sv : widths and multiplies shared by job setup
// =============================================================================

package alm_job_pkg;

  import alm_pkg::*;

  // E / Qm reaches 4 * 65535 and E 32 * 65535 before the E1 check rejects it
  localparam int ROW_SYMBOLS_W = NRE_W + 2;
  localparam int LLRS_W = ROW_SYMBOLS_W + 3;

  // M_sc = 12 * TP_MRB, checked against the sizes only after it is formed
  localparam int MSC_W = TP_MRB_W + 4;

  // NL * count by one add and a shift, NL being 1 to 4
  function automatic logic [ROW_SYMBOLS_W-1:0] times_layers(logic [NRE_W-1:0] count,
                                                            logic [1:0] layers_minus_1);
    unique case (layers_minus_1)
      2'd1:    return ROW_SYMBOLS_W'(count) << 1;
      2'd2:    return ROW_SYMBOLS_W'(count) + (ROW_SYMBOLS_W'(count) << 1);
      2'd3:    return ROW_SYMBOLS_W'(count) << 2;
      default: return ROW_SYMBOLS_W'(count);
    endcase
  endfunction

  // Qm * symbols by one add and shifts, Qm being 1, 2, 4, 6 or 8
  function automatic logic [LLRS_W-1:0] times_qm(logic [ROW_SYMBOLS_W-1:0] symbols, logic [3:0] qm);
    unique case (qm)
      4'd2:    return LLRS_W'(symbols) << 1;
      4'd4:    return LLRS_W'(symbols) << 2;
      4'd6:    return (LLRS_W'(symbols) << 2) + (LLRS_W'(symbols) << 1);
      4'd8:    return LLRS_W'(symbols) << 3;
      default: return LLRS_W'(symbols);
    endcase
  endfunction

endpackage
