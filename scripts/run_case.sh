#!/bin/bash
# usage: scripts/run_case.sh CASE_DIR [SIMULATOR]
set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 CASE_DIR [SIMULATOR]" >&2
  exit 2
fi

case_dir=${1%/}
sim=${2:-${TCN_SIM:-build/top/Vtb_top}}
seed=${SEED:-1}
name=$(basename "$case_dir")

if [ ! -f "$case_dir/config.txt" ] || [ ! -f "$case_dir/apb.txt" ]; then
  echo "FAIL $name: $case_dir is not a prepared case"
  exit 1
fi
if [ ! -x "$sim" ]; then
  echo "FAIL $name: simulator $sim is not built"
  exit 1
fi

log=$case_dir/sim.log
"$sim" +case="$case_dir" +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
code=$?

value() {
  awk -v key="$1" '$1 == key { print $2 }' "$case_dir/results.txt" 2>/dev/null
}

status=$(value status)
if [ "$code" -eq 0 ] && [ "$status" = PASS ]; then
  echo "PASS $name cycles=$(value cycles) rd_bytes=$(value rd_bytes) wr_bytes=$(value wr_bytes)"
  exit 0
fi

# an assertion stops the simulator before the testbench writes its own verdict
reason=$(grep -m1 -E "Assertion failed|tb: FAIL|%Error|%Fatal" "$log")
echo "FAIL $name: ${reason:-simulator exit code $code, see $log}"
exit 1
