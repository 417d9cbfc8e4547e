// =============================================================================
// alm_readout_if.sv : decoder readout, CRC result and CB decision
// =============================================================================

interface alm_readout_if
  import alm_pkg::*;
();

  // systematic columns in column order, de-rotated hard decisions
  logic        col_valid;
  logic        col_ready;
  dec_column_t col;

  // CB CRC of the readout just sent, a fixed time after its last column
  logic        crc_valid;
  logic        crc_pass;

  // commit or discard of that readout; a skipped CB sends only this
  logic        done_valid;
  logic        done_ready;
  dec_done_t   done;

  modport decoder(output col_valid, input col_ready, output col, input crc_valid,
                  input crc_pass, output done_valid, input done_ready, output done);
  modport deseg(input col_valid, output col_ready, input col, output crc_valid,
                       output crc_pass, input done_valid, output done_ready, input done);

endinterface
