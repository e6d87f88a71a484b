#!/usr/bin/env bash
# Run as: tools/gate_reset.sh NETLIST BENCH TOP WORK_DIR MACROS_F SEED
set -euo pipefail

netlist=$1
bench=$2
top=$3
work_dir=$4
macros_f=$5
seed=${6:-1}

timeout_s=${GATE_TIMEOUT:-1800}

: "${PLATFORM_DIR:?PLATFORM_DIR must point to the ASAP7 platform}"

fail() {
  echo "gate-reset: FAIL, $*" >&2
  exit 1
}

[ -s "$netlist" ] || fail "no netlist at $netlist"
[ -s "$bench" ] || fail "no bench at $bench"

# SOURCES
# The kit's RVT cell models, whose flops are tables that start at X, and empty.v for the
# physical cells of a routed netlist.
models=$PLATFORM_DIR/verilog/stdcell
mkdir -p "$work_dir"
files=$work_dir/files.f
{
  ls "$models"/asap7sc7p5t_*_RVT_TT_*.v
  echo "$models/empty.v"
  grep -v '^[[:space:]]*$' "$macros_f"
  echo "$netlist"
  echo "$bench"
} >"$files"
while read -r file; do
  [ -r "$file" ] || fail "missing source $file"
done <"$files"

# RUN
# Four states throughout, with the cells' timing left out so that only their function counts.
log=$work_dir/run.log
start=$(date +%s)
status=0
timeout "$timeout_s" poppy sim -nospecify -f "$files" --top "$top" --seed "$seed" \
  </dev/null >"$log" 2>&1 || status=$?
elapsed=$(($(date +%s) - start))

grep -E '^(PASS|FAIL) ' "$log" || true
if [ $status -eq 124 ]; then
  fail "no end within $timeout_s s (log in $log)"
elif [ $status -ne 0 ]; then
  grep -m 10 -E 'rror' "$log" >&2 || tail -20 "$log" >&2
  fail "the simulator exited with $status after $elapsed s (log in $log)"
elif ! grep -q '^PASS ' "$log" || grep -q '^FAIL ' "$log"; then
  fail "no PASS line from the bench (log in $log)"
fi
echo "gate-reset: PASS in $elapsed s"
