#!/usr/bin/env bash
# =============================================================================
# cocotb_verilator.sh : run one cocotb test on Verilator
# =============================================================================
#
# Same interface as the project's simulator command (see dv/run_tests.py):
# settings arrive in ALM_* variables and results.xml is left in the current
# folder. With ALM_COVERAGE=1 the model counts line and branch coverage and the
# cover points of dv/cover into coverage.dat, and ALM_COVERAGE_TOGGLE=1 adds
# toggle coverage. ALM_BUILD_ONLY=1 stops after the build.

set -euo pipefail

: "${ALM_ROOT:?}" "${ALM_TEST_DIR:?}" "${ALM_TOP:?}" "${ALM_MODULE:?}" "${ALM_FILELISTS:?}"

python_bin=$(command -v python3)
lib_dir=$("$python_bin" -m cocotb_tools.config --lib-dir)
share_dir=$("$python_bin" -m cocotb_tools.config --share)

args=()
for list in $ALM_FILELISTS; do
  args+=(-F "$ALM_ROOT/$list")
done
for define in ${ALM_DEFINES:-}; do
  args+=("+define+$define")
done
for param in ${ALM_PARAMS:-}; do
  args+=("-G$param")
done
if [ "${ALM_COVERAGE:-0}" = 1 ]; then
  args+=(--coverage-line --coverage-user)
  [ "${ALM_COVERAGE_TOGGLE:-0}" = 1 ] && args+=(--coverage-toggle)
  # Cover points ride on the builds that bind the checkers
  case " $ALM_FILELISTS " in
    *" rtl/alm_sva.f "*) args+=(-F "$ALM_ROOT/dv/cover/alm_cover.f") ;;
  esac
fi

# The top-level tests reach the design only through its ports, so only the
# top's own signals are made public there, which nearly halves their run time.
# The unit testbenches look inside their units and keep every signal public.
if [ "$ALM_TOP" = alm_top ]; then
  args+=(--public-depth 1)
else
  args+=(--public-flat-rw)
fi

# Shared model
# With ALM_MODEL_CACHE set, runs of the same build share one model folder. The
# lock is held only while Verilator and make check or refresh it, and an
# unchanged model is left untouched, so a run already started is not disturbed.
model_dir=obj_dir
if [ -n "${ALM_MODEL_CACHE:-}" ]; then
  key=$(printf '%s\n' "$ALM_TOP" "${args[@]}" | sha1sum | cut -c1-16)
  model_dir="$ALM_MODEL_CACHE/$ALM_TOP.$key"
  mkdir -p "$model_dir"
  exec 9> "$model_dir.lock"
  flock 9
fi

# Build
# The generated C++ is compiled as a few large files instead of about 140, one
# per class, whose start-up and header parsing took a third of the top's build.
verilator -cc --exe -Mdir "$model_dir" --top-module "$ALM_TOP" \
  --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  --vpi --prefix Vtop -o Vtop \
  --output-groups 4 \
  -LDFLAGS "-Wl,-rpath,$lib_dir -L$lib_dir -lcocotbvpi_verilator" \
  "${args[@]}" "$share_dir/lib/verilator/verilator.cpp" > build.log 2>&1 \
  || { cat build.log; exit 1; }

# -O1 instead of the default -Os: the top's coverage build takes about half
# (P = 384) to two thirds (P = 64) of the CPU time, and a run about a fifth more
build=(-s -C "$model_dir" -j "${ALM_BUILD_JOBS:-2}" -f Vtop.mk OPT_FAST=-O1 OPT_GLOBAL=-O1)

# Shared runtime
# Verilator's own runtime files are compiled once per cache and set of compile
# commands, and every model of the cache links those objects.
if [ -n "${ALM_MODEL_CACHE:-}" ]; then
  runtime=$(make "${build[@]}" -f - runtime_objects <<< 'runtime_objects: ; @echo $(VK_GLOBAL_OBJS)')
  [ -n "$runtime" ] || { echo "no runtime objects in $model_dir/Vtop.mk"; exit 1; }
  runtime_key=$({ verilator --version; make "${build[@]}" -n -B $runtime; } | sha1sum | cut -c1-16)
  runtime_dir="$ALM_MODEL_CACHE/runtime.$runtime_key"
  exec 8> "$runtime_dir.lock"
  flock 8
  if [ ! -e "$runtime_dir/complete" ]; then
    make "${build[@]}" $runtime >> build.log 2>&1 || { cat build.log; exit 1; }
    mkdir -p "$runtime_dir"
    (cd "$model_dir" && cp $runtime "$runtime_dir/")
    touch "$runtime_dir/complete"
  fi
  exec 8>&-
  build+=(VM_GLOBAL_FAST= VM_GLOBAL_SLOW= "USER_LDFLAGS=$(printf "$runtime_dir/%s " $runtime)")
fi

make "${build[@]}" >> build.log 2>&1 || { cat build.log; exit 1; }
[ -n "${ALM_MODEL_CACHE:-}" ] && exec 9>&-
[ "${ALM_BUILD_ONLY:-0}" = 1 ] && exit 0

# Run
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
exec "$model_dir/Vtop" +verilator+seed+"${ALM_SEED:-1}" +verilator+rand+reset+2
