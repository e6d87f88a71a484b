#!/usr/bin/env bash
set -euo pipefail

top=$1
synth_dir=$2
layout_dir=$3
outdir=$4
macro_names=$5
base_sdc=$6

cores=${PNR_CORES:-4}
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
: "${PLATFORM_DIR:?PLATFORM_DIR must point to the ASAP7 platform}"

mkdir -p "$outdir"
work=$(realpath -m "$outdir/flow")
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base
netlist=$synth_dir/$top.v

if [ ! -s "$netlist" ]; then
  echo "pnr: FAIL, no netlist at $netlist (synthesis writes it)" >&2
  exit 1
fi

# Copies of an earlier run must not outlive a failed one.
rm -f "$outdir/$top".{v,def,sdc,spef,odb,gds}

# INPUTS
# make gets the netlist and SDC with -o, so it never sees them change. A changed netlist,
# constraint, setting or hook therefore clears the results here, and the flow starts over.
# Hooks that the settings take from another folder count as inputs too.
hooks=$(grep -o '\$(DESIGN_DIR)/[^ ]*\.tcl' "$layout_dir/config.mk" | sed "s|^\$(DESIGN_DIR)|$layout_dir|" | sort -u)
inputs=("$netlist" "$base_sdc" "$layout_dir"/*.sdc "$layout_dir"/*.mk $hooks)
for file in "${inputs[@]}"; do
  [ -r "$file" ] || { echo "pnr: FAIL, missing input $file" >&2; exit 1; }
done
stamp=$(cat "${inputs[@]}" | sha1sum | cut -d ' ' -f 1)
if [ "$(cat "$work/inputs.sha1" 2>/dev/null || true)" != "$stamp" ]; then
  rm -rf "$work"
  mkdir -p "$results"
  cp "$netlist" "$results/1_2_yosys.v"
  cp "$layout_dir/layout.sdc" "$results/1_2_yosys.sdc"
  echo "$stamp" >"$work/inputs.sha1"
fi

# FLOW
# The flow's make must not take the project's variables from the caller's make.
unset MAKEFLAGS MFLAGS MAKELEVEL
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$(realpath "$layout_dir/config.mk")"
  WORK_HOME="$work"
  PLATFORM_DIR="$PLATFORM_DIR"
  OPENROAD_EXE="$(command -v laypnr)"
  NUM_CORES="$cores"
  SYNTH_NETLIST_FILES="$(realpath "$netlist")"
  -o "$results/1_2_yosys.v"
  -o "$results/1_2_yosys.sdc")
# The final report stage leaves its log, the target of that stage, even when it stops, and
# make would take it as done, so that stage always runs again.
rm -f "$logs/6_report.log" "$reports/6_signoff.rpt"

start=$(date +%s)
flow_status=0
"${flow[@]}" finish >"$outdir/flow.log" 2>&1 || flow_status=$?
echo "pnr: flow took $(( $(date +%s) - start )) s, log in $outdir/flow.log"
if [ $flow_status -ne 0 ]; then
  grep -E '^(\[ERROR|Error)' "$outdir/flow.log" >&2 || tail -20 "$outdir/flow.log" >&2
  echo "pnr: the flow stopped before its end" >&2
fi

# CHECKS
# The table is printed even after a stop, with what the finished stages reported.
summary_status=0
# PNR_CLOCKS names each clock with the period it must keep, which also turns on the check that
# every other port has its own minimum and maximum delay and no exception.
clock_args=()
for clock in ${PNR_CLOCKS:-}; do
  clock_args+=(--clock "$clock")
done
python3 tools/layout_summary.py --results "$results" --reports "$reports" --logs "$logs" \
  --flat-netlist "$synth_dir/$top.flat.v" --macro-cells "$macro_names" --top "$top" \
  "${clock_args[@]}" | tee "$outdir/summary.rpt" || summary_status=$?

# RESULTS
# The final netlist and design are written ahead of extraction, so they are kept after a
# stop there too.
kept=()
for pair in 6_final.v:$top.v 6_final.def:$top.def 6_final.odb:$top.odb 6_final.sdc:$top.sdc \
  6_final.spef:$top.spef 6_final.gds:$top.gds; do
  if [ -f "$results/${pair%%:*}" ]; then
    cp "$results/${pair%%:*}" "$outdir/${pair#*:}"
    kept+=("$outdir/${pair#*:}")
  fi
done
if [ ${#kept[@]} -gt 0 ]; then
  echo "pnr: routed results ${kept[*]}"
fi

if [ $flow_status -ne 0 ] || [ $summary_status -ne 0 ]; then
  echo "pnr: FAIL, the layout misses a sign-off criterion" >&2
  exit 1
fi
echo "pnr: PASS"
