#!/usr/bin/env bash
# =============================================================================
# run.sh : run every proof job and summarize the results
# =============================================================================
#
# A job passes only when the solver reports PASS and every assertion of its
# harness reached the model. A time-out, an error or an undecided result fails.

set -uo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
build=${1:?usage: run.sh BUILD_DIR}
limit=${FORMAL_TIMEOUT:-240}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# sby file and task
jobs=(
  "alm_cb_buffer"
  "alm_axi_wr_mux"
  "alm_axi_wr_mux_beats"
  "alm_axi_wr_mux_progress"
  "alm_axi_rd_mux"
  "alm_axi_rd_mux_progress"
  "alm_harq_table"
  "alm_out_dma"
  "alm_uci_out"
  "alm_uci_out_progress"
  "alm_fifo registered"
  "alm_fifo fall_through"
  "alm_dec_order"
  "alm_dec_order_cover"
  "alm_sb_codec"
  "alm_sb_codec_lanes"
  "alm_sb_codec_cover"
)

# FORMAL_ONLY, where set, names the jobs to run (file, or file_task); a name
# that matches no job fails the run
if [ -n "${FORMAL_ONLY:-}" ]; then
  selected=()
  for wanted in $FORMAL_ONLY; do
    found=0
    for job in "${jobs[@]}"; do
      read -r file task <<< "$job"
      if [ "$file${task:+_$task}" = "$wanted" ]; then
        selected+=("$job")
        found=1
      fi
    done
    if [ $found -eq 0 ]; then
      echo "FAIL $wanted: no such job"
      exit 1
    fi
  done
  jobs=("${selected[@]}")
fi

# Jobs run side by side, FORMAL_JOBS at once (nproc by default). Each leaves
# one result line, and the lines are printed in the order of the list.
parallel=${FORMAL_JOBS:-$(nproc)}

run_job() {
  local file=$1 task=$2
  local name=$file${task:+_$task}
  local dir=$build/$name
  local result=$build/$name.result
  local start=$SECONDS

  if ! command -v sby > /dev/null; then
    echo "FAIL $name: sby not found" > "$result"
    return
  fi

  # A job may raise its own limit with a "# limit: SECONDS" line
  local job_limit
  job_limit=$(awk '/^# limit:/ {print $3}' "$here/$file.sby")
  job_limit=${job_limit:-$limit}

  (cd "$here" && timeout "$job_limit" sby -f -d "$dir" "$file.sby" $task) > "$build/$name.log" 2>&1
  local rc=$?
  local seconds=$((SECONDS - start))

  local mode depth reach
  mode=$(awk '/^mode/ {print $2}' "$here/$file.sby")
  depth=$(awk '/^depth/ {print $2}' "$here/$file.sby")
  if [ "$mode" = prove ]; then
    reach="unbounded"
  else
    reach="bounded, depth ${depth:-20}"
  fi

  local expected found
  expected=$(awk '/^# asserts:/ {print $3}' "$here/$file.sby")
  found=$(grep -c 'FLAVOR "assert"' "$dir/model/design.il" 2> /dev/null || echo 0)

  if [ $rc -eq 124 ]; then
    echo "FAIL $name: timed out after $job_limit s"
  elif [ -z "$expected" ] || [ "$found" != "$expected" ]; then
    echo "FAIL $name: $found of ${expected:-?} assertions reached the model"
  elif [ $rc -eq 0 ] && grep -q "DONE (PASS" "$dir/logfile.txt" 2> /dev/null; then
    echo "PASS $name: $found assertions, $reach, $seconds s"
  else
    local status
    status=$(grep -o "DONE ([A-Z]*" "$dir/logfile.txt" 2> /dev/null | tr -d '(' | awk '{print $2}')
    echo "FAIL $name: ${status:-ERROR}, $seconds s, log in $build/$name.log"
  fi > "$result"
}

# Start and collect
for job in "${jobs[@]}"; do
  read -r file task <<< "$job"
  rm -f "$build/$file${task:+_$task}.result"
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  run_job "$file" "$task" &
done
wait

passed=0
failed=0
for job in "${jobs[@]}"; do
  read -r file task <<< "$job"
  result=$build/$file${task:+_$task}.result
  if [ -s "$result" ]; then
    cat "$result"
  else
    echo "FAIL $file${task:+_$task}: no result"
  fi
  if [ -s "$result" ] && grep -q '^PASS ' "$result"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
