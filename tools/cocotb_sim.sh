#!/usr/bin/env bash
# =============================================================================
# cocotb_sim.sh : run one cocotb test on Poppy through VPI
# =============================================================================
#
# Called by dv/run_tests.py from the test's build folder. Inputs come from the
# environment: ALM_ROOT, ALM_TEST_DIR, ALM_TOP, ALM_MODULE, ALM_FILELISTS,
# ALM_DEFINES, ALM_PARAMS, ALM_SEED. cocotb writes results.xml in the current
# folder; the runner judges the test from that file, not from the exit code.

set -euo pipefail

: "${ALM_ROOT:?}" "${ALM_TEST_DIR:?}" "${ALM_TOP:?}" "${ALM_MODULE:?}" "${ALM_FILELISTS:?}"

python_bin=$(command -v python3)
export COCOTB_TEST_MODULES="$ALM_MODULE"
export COCOTB_TOPLEVEL="$ALM_TOP"
export COCOTB_RESULTS_FILE="$PWD/results.xml"
export COCOTB_RANDOM_SEED="${ALM_SEED:-1}"
export PYGPI_PYTHON_BIN="$python_bin"
export GPI_USERS="$(cocotb-config --libpython);$("$python_bin" -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH="$ALM_TEST_DIR:$ALM_ROOT/dv:$ALM_ROOT/dv/tests:$ALM_ROOT/dv/model${PYTHONPATH:+:$PYTHONPATH}"
# Assertion rewriting only in the test modules: in every other module it took
# about a second of each run, most of it in the numerical libraries.
export COCOTB_REWRITE_ASSERTION_FILES="test_*.py"

args=()
for list in $ALM_FILELISTS; do
  args+=(-F "$ALM_ROOT/$list")
done
for define in ${ALM_DEFINES:-}; do
  args+=("+define+$define")
done
for param in ${ALM_PARAMS:-}; do
  args+=(-G "$param")
done

# Random start: the test's top and everything below it run in two states from
# values drawn with the test's seed, as after power-up. Tests that look for
# unknown values learn this from ALM_RANDOM_START.
export ALM_RANDOM_START=1

# Assertions stay on. The first failing concurrent assertion ends the run, so
# a broken design fails in seconds instead of running to the wall-clock limit.
exec poppy sim "${args[@]}" \
  --top "$ALM_TOP" \
  --timescale 1ns/1ps \
  --seed "${ALM_SEED:-1}" \
  --two-state=random:"${ALM_SEED:-1}" \
  --two-state-module "$ALM_TOP" \
  --stop-after-errors 1 \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)"
