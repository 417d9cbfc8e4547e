# =============================================================================
# pnr.mk : unit layouts, equivalence and gate-level runs
# =============================================================================

# The router is laypnr under the stock OpenROAD flow, synthesis is gatesyn,
# equivalence is eqcheck and the gate-level simulator is Poppy. Units are the
# top-level instances without u_, or their sub-units where the whole unit is
# too large for one layout. A unit may take its own P by PNR_P_<unit>.
PNR_TOOLS_DIR   := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
PNR_UNITS       ?= axi_rd_mux axi_wr_mux layer_demap cb_split descrambler uci_demux soft_demap \
                   crc_deseg out_dma uci_out regs desc_fetch job_setup harq_table job_slots \
                   rr_row_start rr_row rr_bank rr_input cb_buffer harq_mgr ldpc_seq ldpc_dp
PNR_P           ?= 64
PNR_P_ldpc_dp   ?= 32
PNR_CORES       ?= 2
PNR_GATE_P      ?= 64
PNR_DIR          = $(BUILD)/pnr

pnr_p = $(or $(PNR_P_$(1)),$(PNR_P))

PNR_CMD = \
  $(foreach u,$(PNR_UNITS),$(PNR_TOOLS_DIR)/pnr_unit.sh $(ROOT) $(PNR_DIR)/$(u)_p$(call pnr_p,$(u)) \
    $(u) $(call pnr_p,$(u)) $(PNR_CORES) || true;) \
  $(PNR_TOOLS_DIR)/gate_sim.sh $(ROOT) $(PNR_DIR)/gate_p$(PNR_GATE_P) $(PNR_GATE_P) $(PNR_CORES) || true; \
  $(PNR_REPORT_CMD)

PNR_REPORT_CMD = \
  python3 $(PNR_TOOLS_DIR)/pnr_report.py $(PNR_DIR) --gate gate_p$(PNR_GATE_P) \
    --units $(foreach u,$(PNR_UNITS),$(u):$(call pnr_p,$(u))) | tee $(PNR_DIR)/summary.txt
