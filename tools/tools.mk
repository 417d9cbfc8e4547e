# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# =============================================================================

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Simulation
SIM_CMD           ?= $(abspath $(TOOLS_DIR))/cocotb_sim.sh

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --rules chip --no-latches

# Macro models are read as trusted files: they stand for library cells.
# $(call elab_run,TOP,DEFINES,FILELISTS,TRUSTED_FILES,PARAMS)
define elab_run
$(ELAB_CMD) --top $(1) $(foreach d,$(2),-D $(d)) $(foreach p,$(5),-G $(p)) \
  $(foreach f,$(4),--ours $(f)) $(foreach l,$(3),-F $(l))
endef

# Synthesis
SYNTH_CMD =
