#!/usr/bin/env bash
set -euo pipefail

top=$1
filelist=$2
sdc=$3
outdir=$4
macro_names=$5
parameters=${6:-}

threads=${SYNTH_THREADS:-4}
proof_dir=${SYNTH_PROOF_DIR:-}
specification=${SPECIFICATION:-doc/specification.rst}
units=${SYNTH_UNITS:-"u_regs=atw_regs u_sched=atw_sched u_setup=atw_setup u_warp=atw_warp \
u_tcache=atw_tcache u_fetch=atw_fetch u_filter=atw_filter u_wr=atw_wr"}

: "${PLATFORM_DIR:?PLATFORM_DIR must point to the ASAP7 platform}"
export PLATFORM_DIR

macro_libs=()
for name in $macro_names; do
  lib=$PLATFORM_DIR/lib/NLDM/$name.lib
  [ -r "$lib" ] || { echo "synth: missing Liberty file $lib" >&2; exit 1; }
  macro_libs+=("$lib")
done

# SYNTHESIS
# Each unit keeps its own module, so the reports give figures by unit.
mkdir -p "$outdir"
rm -f "$outdir"/*.rpt "$outdir"/*.v "$outdir"/registers.tsv
unit_modules=$(for pair in $units; do printf '%s ' "${pair#*=}"; done)
status=0
gatesyn tools/synth.tcl "$top" "$filelist" "$sdc" "$outdir" "$threads" \
  "${macro_libs[*]}" "$parameters" "$unit_modules" "$proof_dir" >"$outdir/synth.log" 2>&1 || status=$?
if [ $status -ne 0 ]; then
  grep -E '^(ERROR|Error)' "$outdir/synth.log" >&2 || tail -20 "$outdir/synth.log" >&2
  echo "synth: FAIL, synthesis exited with $status (log in $outdir/synth.log)" >&2
  exit 1
fi

# A warning on a constraint means a port or clock went untimed.
if grep -E '\[SDC-[0-9]+\]' "$outdir/synth.log" >&2; then
  echo "synth: FAIL, the constraints were not read cleanly" >&2
  exit 1
fi

# REPORTS
for report in results area cells memories slack paths endpoints endpoints_pin_loads estimate design_rules self_check; do
  if [ ! -s "$outdir/$report.rpt" ]; then
    echo "synth: FAIL, report $outdir/$report.rpt is missing or empty" >&2
    exit 1
  fi
done

python3 tools/synth_summary.py --dir "$outdir" --top "$top" \
  --specification "$specification" --units "$units" --parameters "$parameters"
