#!/usr/bin/env bash
# Run as: tools/eqcheck.sh TOP PROOF_DIR NETLIST WORK_DIR MACRO_NAMES
set -euo pipefail

top=$1
proof_dir=$2
netlist=$3
work_dir=$4
macro_names=$5

budget=${EQ_BUDGET_S:-3600}
threads=${EQ_THREADS:-2}

: "${PLATFORM_DIR:?PLATFORM_DIR must point to the ASAP7 platform}"

fail() {
  echo "eqcheck: FAIL, $*" >&2
  exit 1
}

for file in "$proof_dir/reference.v" "$netlist"; do
  [ -s "$file" ] || fail "missing or empty input $file"
done
[ -f "$proof_dir/reference.v.boxes" ] || fail "missing $proof_dir/reference.v.boxes"
[ -d "$proof_dir/stages" ] || fail "no stages folder in $proof_dir (synthesis ran without it)"

# LIBRARIES
# The same slow-corner RVT cells as synthesis, with the SRAM macros compared at their pins.
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$PLATFORM_DIR/lib/NLDM/asap7sc7p5t_$group")
done
for name in $macro_names; do
  libs+=("$PLATFORM_DIR/lib/NLDM/$name.lib")
done
lib_list=""
for lib in "${libs[@]}"; do
  [ -r "$lib" ] || fail "missing Liberty file $lib"
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done

# INPUTS
# The checker refuses inputs in its working folder and paths through links, so every input is
# copied one folder below a working folder given by its real path.
work=$(realpath -m "$work_dir")
rm -rf "$work"
mkdir -p "$work/in"
cp -L "$proof_dir/reference.v" "$proof_dir/reference.v.boxes" "$work/in/"
cp -L "$netlist" "$work/in/netlist.v"
cp -rL "$proof_dir/stages" "$work/in/stages"

# JOB
# Two clocks need control_rule off, which leaves glitches and the clock crossings to the
# crossings' own checks.
{
  echo "input_paths:"
  echo "  - ['in/reference.v', 'in/reference.v.boxes']"
  echo "  - ['in/netlist.v', 'in/reference.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$lib_list]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk', 'display_clk']"
  echo "control_rule: off"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$work/job.yaml"

# CHECK
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml >run.log 2>&1) || status=$?
elapsed=$(($(date +%s) - start))

grep -E '^eqcheck: ' "$work/run.log" | grep -v 'the search is at work' | tail -5 || true
case $status in
  0) echo "eqcheck: PASS, $netlist equals the RTL ($elapsed s, log in $work)" ;;
  1) fail "not equivalent after $elapsed s (report in $work/report.json)" ;;
  2) fail "no answer within $elapsed s of a $budget s budget (log in $work)" ;;
  3) fail "the netlist was refused (log in $work/run.log)" ;;
  4) fail "the job, a library or the reference was refused (log in $work/run.log)" ;;
  *) fail "the checker could not run, exit $status (log in $work/run.log)" ;;
esac
