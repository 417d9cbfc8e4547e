// =============================================================================
// alm_lint_waivers.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Each waiver is one lint_off line, narrowed by -file and -match where the
// rule allows, with its reason in the comment line above it.
