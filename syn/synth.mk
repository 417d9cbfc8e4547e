# =============================================================================
# synth.mk : libraries and settings for synthesis of alm_top
# =============================================================================

# FLOW_HOME is the OpenROAD-flow-scripts folder that holds the ASAP7 platform
PLATFORM_DIR          ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR               ?= $(PLATFORM_DIR)/lib/NLDM

# Slow corner, RVT
LIB_FILES             =  $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
                         AO_RVT_SS_nldm_211120.lib.gz \
                         INVBUF_RVT_SS_nldm_220122.lib.gz \
                         OA_RVT_SS_nldm_211120.lib.gz \
                         SEQ_RVT_SS_nldm_220123.lib \
                         SIMPLE_RVT_SS_nldm_211120.lib.gz)

# Memory macros, the same set as the simulation models
ADDITIONAL_LIBS       =  $(addprefix $(LIB_DIR)/,$(addsuffix .lib,$(basename $(notdir \
                         $(shell grep -E '^macros/' $(ROOT)/rtl/alm_sim.f)))))

DONT_USE_CELLS        =  *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Arrays over 4,096 bits belong in a RAM wrapper, which maps them to macros.
# Synthesis stops on any other.
SYNTH_MEMORY_MAX_BITS =  4096

SYNTH_TOP             =  alm_top
SYNTH_FILELIST        =  rtl/alm_top.f
SYNTH_SDC             =  syn/alm_top.sdc
SYNTH_DIR             =  $(BUILD)/synth

# Top-level instances, for the worst path of each unit. An instance in a
# generate loop is listed once for each index, under its netlist name
# (g_core[0].u_ldpc), with the loop bound taken from the package default. A
# bound that is not found gives the index ?, which matches no cell, so the unit
# shows in the summary without a timed endpoint.
SYNTH_UNITS           =  $(shell awk ' \
  /localparam int [A-Z_0-9]+ *= *[0-9]+;/ { \
    sub(/;.*/, "", $$5); \
    bound[$$3] = $$5; \
  } \
  /^ *for .*genvar .* begin *: *g_[a-z_0-9]+ *$$/ { \
    match($$0, /^ */); \
    depth = RLENGTH; \
    scope = $$NF; \
    count = "?"; \
    if (match($$0, /< *[A-Za-z_0-9]+ *;/)) { \
      limit = substr($$0, RSTART + 1, RLENGTH - 2); \
      gsub(/ /, "", limit); \
      if (limit ~ /^[0-9]+$$/) count = limit; \
      else if (limit in bound) count = bound[limit]; \
    } \
    next; \
  } \
  scope != "" && $$1 == "end" && index($$0, "end") == depth + 1 { scope = ""; next } \
  $$NF == "\050" && $$(NF-1) ~ /^u_/ { \
    if (scope == "") { print $$(NF-1); next } \
    if (count == "?") { print scope "[?]." $$(NF-1); next } \
    for (i = 0; i < count; i++) print scope "[" i "]." $$(NF-1); \
  }' $(ROOT)/rtl/common/alm_pkg.sv $(ROOT)/rtl/alm_top.sv)

# Inner instances with rows of their own in the summary, by path below the top
SYNTH_INNER_UNITS     =  u_rr/u_harq_mgr \
                         u_rr/u_harq_mgr/u_writeback \
                         u_rr/u_harq_mgr/u_writeback/u_pack \
                         u_rr/u_harq_mgr/u_prefetch \
                         u_rr/u_harq_mgr/u_prefetch/u_unpack \
                         u_job_ctrl/u_job_setup \
                         u_job_ctrl/u_harq_table \
                         u_tp_deprecode/u_engine \
                         u_tp_deprecode/u_engine/u_butterfly
