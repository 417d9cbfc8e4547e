# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# =============================================================================

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Simulation
SIM_CMD           ?= $(abspath $(TOOLS_DIR))/cocotb_sim.sh

# The simulator's mark of a failed concurrent assertion in its log
SIM_ASSERT_FAIL = [ProcAssertFail]

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --rules chip --no-latches

# Any warning fails the check. SV-222 in particular marks a subroutine that
# reads a signal other than through its arguments: the netlist follows that
# signal at once, and a simulator only when an argument changes.
ELAB_WARNINGS = awk '{ print } /^Warning:/ { warned = 1 } END { exit warned }'

# Macro models are read as trusted files: they stand for library cells.
# $(call elab_run,TOP,DEFINES,FILELISTS,TRUSTED_FILES,PARAMS)
define elab_run
$(ELAB_CMD) --top $(1) $(foreach d,$(2),-D $(d)) $(foreach p,$(5),-G $(p)) \
  $(foreach f,$(4),--ours $(f)) $(foreach l,$(3),-F $(l)) 2>&1 | $(ELAB_WARNINGS)
endef

# Synthesis: the script writes the netlist and reports, the summary judges them
SYNTH_CMD = rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR) && \
  env ALM_ROOT=$(ROOT) ALM_SYNTH_OUT=$(SYNTH_DIR) ALM_SYNTH_TOP=$(SYNTH_TOP) \
      ALM_SYNTH_FILELIST=$(SYNTH_FILELIST) ALM_SYNTH_SDC=$(SYNTH_SDC) \
      ALM_SYNTH_LIBS="$(LIB_FILES) $(ADDITIONAL_LIBS)" ALM_SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
      ALM_SYNTH_UNITS="$(SYNTH_UNITS)" ALM_SYNTH_INNER_UNITS="$(SYNTH_INNER_UNITS)" \
      ALM_SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) ALM_SYNTH_THREADS=$(JOBS) \
    gatesyn $(TOOLS_DIR)/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1 \
    || { tail -n 20 $(SYNTH_DIR)/synth.log; echo "FAIL synthesis, log in $(SYNTH_DIR)/synth.log"; exit 1; }; \
  python3 $(TOOLS_DIR)/synth_summary.py $(SYNTH_DIR) $(SYNTH_UNITS) --inner $(SYNTH_INNER_UNITS) \
    | tee $(SYNTH_DIR)/summary.txt
