#!/usr/bin/env bash
# =============================================================================
# pnr_unit.sh : synthesis, layout and equivalence of one unit
# =============================================================================
#
# Usage: pnr_unit.sh ROOT BUILD_DIR UNIT P CORES [STEPS]
# STEPS is any of synth, layout, equiv (all three by default). Each step
# leaves its log and a status file (exit code) in BUILD_DIR, which
# pnr_report.py reads.

set -uo pipefail

root=$1
build=$2
unit=$3
p=$4
cores=$5
steps=${6:-synth layout equiv}

top=alm_pnr_$unit
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
laypnr_exe=$(command -v laypnr)

# Slow-corner RVT cells, as for the full-size synthesis; macros read last
cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=()
for model in $(grep -E '^macros/' "$root/rtl/alm_sim.f"); do
  macro_libs+=("$lib_dir/$(basename "${model%.sv}").lib")
done

sources=(-F "$root/rtl/alm_top.f" -I "$root/syn/pnr" "$root/syn/pnr/$top.sv")

mkdir -p "$build"
cd "$build" || exit 2

run_step() {
  local name=$1
  shift
  rm -f "$name.status"
  local start=$SECONDS
  ( "$@" ) > "$name.log" 2>&1
  local code=$?
  echo "$code" > "$name.status"
  echo "pnr: $unit P=$p $name exit $code after $((SECONDS - start)) s"
  return "$code"
}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

synth() {
  rm -rf synth && mkdir -p synth
  local lib_args=()
  for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
    lib_args+=(--lib "$lib")
  done
  gatesyn --top "$top" "${lib_args[@]}" \
    --sdc "$root/syn/pnr/alm_pnr.sdc" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --same-polarity --reset rst_n --mem-max-bits 16384 --separator / \
    --threads "$cores" -D "ALM_P=$p" \
    --stages synth/stages --stat synth/cells.rpt -o synth/net.v \
    "${sources[@]}"
}

# -----------------------------------------------------------------------------
# Layout by the stock flow
# -----------------------------------------------------------------------------

layout() {
  rm -rf flow && mkdir -p flow
  cd flow || return 2
  # The flow's make fails under the job server of a parallel make pnr
  MAKEFLAGS= MFLAGS= make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    OPENROAD_EXE="$laypnr_exe" \
    WORK_HOME="$PWD" \
    PNR_UNIT="$unit" PNR_P="$p" PNR_CORES="$cores" \
    PNR_NETLIST="$build/synth/net.v"
}

# -----------------------------------------------------------------------------
# Equivalence of the routed netlist with the RTL
# -----------------------------------------------------------------------------

# eqcheck refuses inputs in its working folder, so they sit in in/
equiv() {
  local routed="$build/flow/results/asap7/${unit}_p$p/base/6_final.v"
  [ -f "$routed" ] || { echo "no routed netlist $routed"; return 2; }
  rm -rf equiv && mkdir -p equiv/in
  cp "$routed" equiv/in/routed.v
  cp -r synth/stages equiv/in/stages

  local lib_args=()
  for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
    lib_args+=(--lib "$lib")
  done
  gatesyn ref --top "$top" "${lib_args[@]}" -D "ALM_P=$p" \
    --findings equiv/in/findings.txt -o equiv/in/ref.v "${sources[@]}" || return 2

  # Where the reference holds x (reads past an array's end and the like), an
  # x may stand for any value that serves; elsewhere the stricter rule holds.
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' equiv/in/findings.txt; then
    golden_x=dont_care
  fi

  local lib_list
  lib_list=$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}")
  cat > equiv/job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 1800
JOB
  cd equiv || return 2
  eqcheck --config job.yaml
}

for step in $steps; do
  run_step "$step" "$step" || exit 1
  cd "$build" || exit 2
done
