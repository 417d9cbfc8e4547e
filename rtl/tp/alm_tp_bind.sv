// =============================================================================
// alm_tp_bind.sv : checker binds for the transform deprecoder
// =============================================================================

bind alm_tp_butterfly alm_tp_butterfly_sva u_alm_tp_butterfly_sva (.*);
