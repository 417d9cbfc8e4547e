# =============================================================================
# pnr.mk : unit layouts, equivalence and gate-level runs
# =============================================================================

# The router is laypnr under the stock OpenROAD flow, synthesis is gatesyn,
# equivalence is eqcheck and the gate-level simulator is Poppy. Units are the
# top-level instances without u_, or their sub-units where the whole unit is
# too large for one layout. A unit may take its own P by PNR_P_<unit>.
# PNR_JOBS builds run at once, each with PNR_CORES threads and its own folder,
# and an empty PNR_GATE_P leaves out the gate-level run. The default list
# starts with the largest builds, so that a parallel run ends sooner. Builds
# and the gate-level run go on past a failure, and pnr_report.py gives the
# verdict from the statuses and reports that they leave.
PNR_TOOLS_DIR   := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
PNR_UNITS       ?= ldpc_dp tp_engine job_slots out_dma crc_deseg tp_butterfly soft_demap uci_store \
                   harq_table harq_mgr cb_buffer ldpc_seq descrambler uci_out job_setup uci_segments \
                   tp_buffers uci_map tp_output rr_row rr_bank uci_setup cb_split desc_fetch axi_rd_mux \
                   tp_input rr_input uci_demux layer_demap rr_row_start uci_issue dec_dispatch regs \
                   axi_wr_mux sb_unpack sb_pack
PNR_P           ?= 64
PNR_P_ldpc_dp   ?= 32
PNR_CORES       ?= 2
PNR_JOBS        ?= 1
PNR_GATE_P      ?= 64
PNR_DIR          = $(BUILD)/pnr

pnr_p = $(or $(PNR_P_$(1)),$(PNR_P))

PNR_CMD = \
  $(if $(PNR_UNITS),$(MAKE) --no-print-directory -C $(ROOT) -j $(PNR_JOBS) $(addprefix pnr-build-,$(PNR_UNITS));) \
  $(if $(PNR_GATE_P),rm -f $(PNR_DIR)/gate_p$(PNR_GATE_P)/*.status; \
    $(PNR_TOOLS_DIR)/gate_sim.sh $(ROOT) $(PNR_DIR)/gate_p$(PNR_GATE_P) $(PNR_GATE_P) $(PNR_CORES) || true;) \
  $(PNR_REPORT_CMD)

PNR_REPORT_CMD = \
  python3 $(PNR_TOOLS_DIR)/pnr_report.py $(PNR_DIR) $(if $(PNR_GATE_P),--gate gate_p$(PNR_GATE_P)) \
    --units $(foreach u,$(PNR_UNITS),$(u):$(call pnr_p,$(u))) | tee $(PNR_DIR)/summary.txt

# One build. A pattern rule never becomes the default goal of the Makefile.
# The statuses of an earlier run are removed first, so that a script that
# stops before its first step leaves the build failed, not as it was.
pnr-build-%:
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/$*_p$(call pnr_p,$*)/*.status
	@$(PNR_TOOLS_DIR)/pnr_unit.sh $(ROOT) $(PNR_DIR)/$*_p$(call pnr_p,$*) $* $(call pnr_p,$*) $(PNR_CORES) || true
