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

# Top-level instances, for the worst path of each unit
SYNTH_UNITS           =  $(shell awk '$$NF == "\050" && $$(NF-1) ~ /^u_/ {print $$(NF-1)}' $(ROOT)/rtl/alm_top.sv)
