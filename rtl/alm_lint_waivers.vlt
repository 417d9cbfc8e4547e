// =============================================================================
// alm_lint_waivers.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Each waiver is one lint_off line, narrowed by -file and -match where the
// rule allows, with its reason in the comment line above it.

// The stream interface carries its clock and reset for the bound stream
// checkers, which Verilator lints separately from the design.
lint_off -rule UNUSEDSIGNAL -file "*alm_stream_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*alm_stream_if.sv" -match "*'rst_n'*"

// tag_slot keeps only the slot bits of a job tag, dropping the lap bit.
lint_off -rule UNUSEDSIGNAL -file "*alm_pkg.sv" -match "*function variable*'tag'*"

// resp_error reads only bit 1 of a response, which sets SLVERR and DECERR
// apart from OKAY and EXOKAY.
lint_off -rule UNUSEDSIGNAL -file "*alm_pkg.sv" -match "*function variable*'resp'*"

// ABORT is the register's name in the specification; the C++ word clash only
// matters inside Verilator's own generated model, which handles it.
lint_off -rule SYMRSVDWORD -file "*alm_slot_if.sv" -match "*'abort'*"

// The projections of the slot read ports keep only the fields of one unit.
lint_off -rule UNUSEDSIGNAL -file "*alm_pkg.sv" -match "*function variable*'param'*"

// The whole-table view is read by the bound checkers only.
lint_off -rule UNUSEDSIGNAL -file "*alm_slot_view_if.sv" -match "*'param'*"
lint_off -rule UNUSEDSIGNAL -file "*alm_slot_view_if.sv" -match "*'status'*"

// The deprecoder engine's stage index is read by its bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*alm_tp_engine.sv" -match "*'stage'*"

// The generated deprecoder tables hold every field of a size, and each unit
// reads only the fields it needs.
lint_off -rule UNUSEDPARAM -file "*alm_tp_table_pkg.sv"
