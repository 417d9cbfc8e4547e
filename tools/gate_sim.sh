#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh : top-level tests on the synthesized netlist
# =============================================================================
#
# Usage: gate_sim.sh ROOT BUILD_DIR P CORES [STEPS]
# Synthesizes alm_top at the given P, then runs the register test, the
# reset check, a short job in compressed soft-buffer storage and a
# transform-precoded pi/2-BPSK job on the netlist from an all-X start. STEPS is any of synth and
# test, both by default. Each step leaves a log and a
# status file in BUILD_DIR, each test its results.xml and the list of the
# cases it must hold, which pnr_report.py reads.

set -uo pipefail

root=$1
build=$2
p=$3
cores=$4
steps=${5:-synth test}

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_models=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Test folder, module and test filter of each gate-level run. The register
# test's descriptor-error case is left out: it needs the descriptor fetch and
# the decode path to run, which take the netlist several hours in the
# simulator.
tests=(
  "top_regs test_top_regs access_in_first_cycle_after_reset|reset_during_access|read_and_write_in_one_cycle|reset_values_and_fields"
  "gate_reset test_gate_reset control_outputs_known_after_reset"
  "gate_sb test_gate_sb six_bit_job_and_retransmission"
  "gate_tp test_gate_tp pi2_bpsk_transform_precoded_job"
)

mkdir -p "$build"
cd "$build" || exit 2

lib_args=()
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
           asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
           asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  lib_args+=(--lib "$lib_dir/$lib")
done
macro_models=()
for model in $(grep -E '^macros/' "$root/rtl/alm_sim.f"); do
  lib_args+=(--lib "$lib_dir/$(basename "${model%.sv}").lib")
  macro_models+=("$root/rtl/$model")
done

# -----------------------------------------------------------------------------
# Synthesis of the whole top
# -----------------------------------------------------------------------------

if [[ " $steps " == *" synth "* ]]; then
  rm -f synth.status
  gatesyn --top alm_top "${lib_args[@]}" \
    --sdc "$root/syn/alm_top.sdc" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --same-polarity --reset rst_n --mem-max-bits 16384 --separator / \
    --threads "$cores" -D "ALM_P=$p" -o alm_top.v \
    -F "$root/rtl/alm_top.f" > synth.log 2>&1
  code=$?
  echo "$code" > synth.status
  echo "gate: synthesis of alm_top P=$p exit $code"
  [ "$code" -eq 0 ] || exit 1
fi
[[ " $steps " == *" test "* ]] || exit 0

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# Four-state start, no random initial values, cell timing checks off
python_bin=$(command -v python3)
for entry in "${tests[@]}"; do
  read -r folder module filter <<< "$entry"
  rm -rf "$folder" && mkdir -p "$folder"
  tr '|' '\n' <<< "$filter" > "$folder.cases"
  (
    cd "$folder" || exit 2
    export COCOTB_TEST_MODULES=$module
    export COCOTB_TEST_FILTER="\\.($filter)\$"
    export COCOTB_TOPLEVEL=alm_top
    export COCOTB_RESULTS_FILE=$PWD/results.xml
    export COCOTB_RANDOM_SEED=1
    export PYGPI_PYTHON_BIN=$python_bin
    export GPI_USERS="$(cocotb-config --libpython);$("$python_bin" -m cocotb_tools.config --pygpi-entry-point)"
    export PYTHONPATH="$root/dv/tests/$folder:$root/dv:$root/dv/tests:$root/dv/model${PYTHONPATH:+:$PYTHONPATH}"
    poppy sim "$build/alm_top.v" "$cell_models"/*RVT*.v "$cell_models/empty.v" "${macro_models[@]}" \
      --top alm_top --timescale 1ns/1ps -nospecify --seed 1 \
      -vpi "$(cocotb-config --lib-name-path vpi icarus)"
  ) > "$folder.log" 2>&1
  code=$?
  echo "$code" > "$folder.status"
  echo "gate: $folder exit $code"
done
