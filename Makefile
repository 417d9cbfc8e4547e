# =============================================================================
# Makefile : lint, test, elaboration and synthesis entry points
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD       := $(ROOT)/build
JOBS        ?= $(shell nproc)

include $(ROOT)/syn/synth.mk
include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/pnr.mk

# =============================================================================
# Builds
# =============================================================================

TOP_LIST    := rtl/alm_top.f
COMMON_LIST := rtl/alm_common.f
SIM_LIST    := rtl/alm_sim.f
SVA_LIST    := rtl/alm_sva.f
WAIVERS     := rtl/alm_lint_waivers.vlt

# Until the top exists, every common block is linted and elaborated alone
COMMON_SRCS := $(addprefix rtl/,$(shell grep -E '^common/alm_(fifo|skid|seq_div|ram_1rw|ram_1r1w)\.sv' $(COMMON_LIST) 2>/dev/null))
COMMON_TOPS := $(basename $(notdir $(COMMON_SRCS)))
HAVE_TOP    := $(wildcard $(TOP_LIST))
# Top builds as P:DEC_CORES. The one-core build is checked at the small size.
LINT_BUILDS := 384:2 64:2 64:1

SIM_FILES   = $(addprefix rtl/,$(shell grep -vE '^\s*(//|$$)' $(SIM_LIST)))

# =============================================================================
# Lint
# =============================================================================

VERILATOR_LINT = verilator --lint-only -Wall --quiet-stats $(WAIVERS)

# slang: unused-but-set warnings stay on, and any warning fails the build.
# The checker pass alone skips every bind into a design module, because the
# module is unknown there, so the checkers are also linted bound into the top.
SLANG_LINT = slang --quiet -Werror --timescale 1ns/1ps

.PHONY: lint
lint:
	@mkdir -p $(BUILD)/lint
	@failed=0; \
	if [ -n "$(HAVE_TOP)" ]; then \
	  echo "lint: alm_top at P:DEC_CORES = $(LINT_BUILDS)"; \
	  for b in $(LINT_BUILDS); do \
	    define="+define+ALM_P=$${b%%:*}+ALM_DEC_CORES=$${b##*:}"; \
	    $(VERILATOR_LINT) --top-module alm_top $$define -F $(TOP_LIST) -v $(SIM_FILES) \
	      || { echo "FAIL verilator alm_top $$b"; failed=1; }; \
	    $(SLANG_LINT) --top alm_top $$define -F $(TOP_LIST) -v $(SIM_FILES) \
	      || { echo "FAIL slang alm_top $$b"; failed=1; }; \
	  done; \
	else \
	  echo "lint: no rtl/alm_top.f yet, linting the common blocks alone"; \
	  for top in $(COMMON_TOPS); do \
	    $(VERILATOR_LINT) --top-module $$top rtl/common/$$top.sv -v $(SIM_FILES) \
	      || { echo "FAIL verilator $$top"; failed=1; }; \
	    $(SLANG_LINT) --top $$top rtl/common/$$top.sv $(SIM_FILES) \
	      || { echo "FAIL slang $$top"; failed=1; }; \
	  done; \
	  echo "lint: RAM wrappers built from macros"; \
	  $(VERILATOR_LINT) --top-module alm_ram_1rw -GWORDS=300 -GWIDTH=100 rtl/common/alm_ram_1rw.sv -v $(SIM_FILES) \
	    || { echo "FAIL verilator alm_ram_1rw macros"; failed=1; }; \
	  $(VERILATOR_LINT) --top-module alm_ram_1r1w -GWORDS=130 -GWIDTH=100 rtl/common/alm_ram_1r1w.sv -v $(SIM_FILES) \
	    || { echo "FAIL verilator alm_ram_1r1w macros"; failed=1; }; \
	fi; \
	echo "lint: checkers and simulation models (slang)"; \
	$(SLANG_LINT) --ignore-unknown-modules -F $(COMMON_LIST) -F $(SVA_LIST) $(SIM_FILES) \
	  || { echo "FAIL slang checkers"; failed=1; }; \
	if [ -n "$(HAVE_TOP)" ]; then \
	  echo "lint: checkers bound into alm_top at P:DEC_CORES = $(LINT_BUILDS) (slang)"; \
	  for b in $(LINT_BUILDS); do \
	    define="+define+ALM_P=$${b%%:*}+ALM_DEC_CORES=$${b##*:}"; \
	    $(SLANG_LINT) --top alm_top $$define -F $(TOP_LIST) -F $(SVA_LIST) -v $(SIM_FILES) \
	      || { echo "FAIL slang checkers in alm_top $$b"; failed=1; }; \
	  done; \
	fi; \
	if [ $$failed -ne 0 ]; then echo "lint: FAILED"; exit 1; fi; \
	echo "lint: passed"

# =============================================================================
# Elaboration
# =============================================================================

.PHONY: elab
elab:
	@failed=0; \
	if [ -n "$(HAVE_TOP)" ]; then \
	  for b in $(LINT_BUILDS); do \
	    echo "elab: alm_top at P:DEC_CORES = $$b"; \
	    $(call elab_run,alm_top,ALM_P=$${b%%:*} ALM_DEC_CORES=$${b##*:},$(TOP_LIST),$(SIM_FILES)) \
	      || { echo "FAIL elab alm_top $$b"; failed=1; }; \
	  done; \
	else \
	  echo "elab: no rtl/alm_top.f yet, elaborating the common blocks alone"; \
	  for top in $(COMMON_TOPS); do \
	    echo "elab: $$top"; \
	    $(call elab_run,$$top,,$(COMMON_LIST),$(SIM_FILES)) || { echo "FAIL elab $$top"; failed=1; }; \
	  done; \
	  echo "elab: RAM wrappers built from macros"; \
	  $(call elab_run,alm_ram_1rw,,$(COMMON_LIST),$(SIM_FILES),WORDS=300 WIDTH=100) || { echo "FAIL elab alm_ram_1rw macros"; failed=1; }; \
	  $(call elab_run,alm_ram_1r1w,,$(COMMON_LIST),$(SIM_FILES),WORDS=130 WIDTH=100) || { echo "FAIL elab alm_ram_1r1w macros"; failed=1; }; \
	fi; \
	if [ $$failed -ne 0 ]; then echo "elab: FAILED"; exit 1; fi; \
	echo "elab: passed"

# =============================================================================
# Tests
# =============================================================================

T ?=

.PHONY: test test-list test-verilator
test:
	python3 dv/run_tests.py --sim "$(SIM_CMD)" --build $(BUILD)/tests -j $(JOBS) $(T)

test-list:
	@python3 dv/run_tests.py --list

# The same tests under Verilator, for coverage
SIM_CMD_VERILATOR ?= $(ROOT)/dv/cocotb_verilator.sh

test-verilator:
	python3 dv/run_tests.py --sim "$(SIM_CMD_VERILATOR)" --build $(BUILD)/tests-verilator \
	  --model-cache $(BUILD)/tests-verilator/models -j $(JOBS) $(T)

# Line and branch coverage of the shipped RTL and the cover points under Verilator,
# reported in build/coverage
.PHONY: coverage
coverage:
	python3 dv/coverage.py --build $(BUILD)/coverage -j $(JOBS) $(T)

# The coverage models alone, built as make coverage builds them
.PHONY: coverage-models
coverage-models:
	python3 dv/coverage.py --build $(BUILD)/coverage --build-only -j $(JOBS) $(T)

# Measurements too long for every landing: the folders marked SUITE = perf
.PHONY: perf
perf:
	python3 dv/run_tests.py --sim "$(SIM_CMD)" --build $(BUILD)/perf --suite perf -j $(JOBS) $(T)

# =============================================================================
# Formal
# =============================================================================

.PHONY: formal
formal:
	bash formal/run.sh $(BUILD)/formal

# =============================================================================
# Mutants
# =============================================================================

# Only the units listed in ci_units.txt run; a unit joins once its own tests pass.
# M runs the named rows alone (make mutants M="m16 m20"). MUTANT_BASE names the
# build folder of an earlier make test whose passing runs stand for the
# unmutated runs, if no source changed since.
M ?=
MUTANT_BASE ?=

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --units-file dv/mutants/ci_units.txt --sim "$(SIM_CMD)" \
	  --assert-failure "$(SIM_ASSERT_FAIL)" --build $(BUILD)/mutants \
	  --results $(BUILD)/mutants/results.tsv -j $(JOBS) \
	  $(if $(MUTANT_BASE),--base-from $(MUTANT_BASE)) $(M)

# =============================================================================
# Synthesis and models
# =============================================================================

.PHONY: synth model
synth:
	@$(SYNTH_CMD)

# Bit-exact decoder against float sum-product decoding at 10% BLER, outside CI
.PHONY: decoder-gap
decoder-gap:
	python3 dv/model/decoder_gap.py --blocks 1000 --workers 2

# Combining loss of 6- and 4-bit soft-buffer storage against 8 bits at 10% BLER,
# outside CI
.PHONY: sb-quality
sb-quality:
	python3 dv/model/sb_quality.py --blocks 500 --workers 2

# Fixed-point transform deprecoding against floating point: SQNR at every size
# and the loss at 10% BLER, outside CI
.PHONY: tp-quality
tp-quality:
	python3 dv/model/tp_quality.py --blocks 400 --workers 3 --save $(BUILD)/tp-quality/points.pkl

# The same two measurements at an equalizer's scale that takes the LLRs of the
# operating point to the clip, at LLR_CLIP = 127 and 63, outside CI
FULL_RANGE_CLIPS ?= 127 63

.PHONY: decoder-gap-full sb-quality-full
decoder-gap-full:
	@failed=0; for clip in $(FULL_RANGE_CLIPS); do \
	  python3 dv/model/decoder_gap.py --outer-llr 127 --clip $$clip --blocks 500 --workers 2 \
	    || failed=1; \
	done; exit $$failed

sb-quality-full:
	@failed=0; for clip in $(FULL_RANGE_CLIPS); do \
	  python3 dv/model/sb_quality.py --outer-llr 127 --clip $$clip --blocks 300 --workers 2 \
	    || failed=1; \
	done; exit $$failed

# The reference model's own checks against py3gpp and hand-worked values
model:
	cd dv/model && python3 -m pytest -q -p no:cacheprovider tests

# =============================================================================
# Layout
# =============================================================================

# Unit layouts with equivalence, and gate-level tests of the top, outside CI.
# PNR_UNITS, PNR_P and PNR_P_<unit> pick the builds, PNR_JOBS runs that many
# at once, and pnr-report reads them again.
.PHONY: pnr pnr-report
pnr:
	@mkdir -p $(PNR_DIR); $(PNR_CMD)

pnr-report:
	@$(PNR_REPORT_CMD)

# =============================================================================
# Housekeeping
# =============================================================================

.PHONY: clean
clean:
	rm -rf $(BUILD)
