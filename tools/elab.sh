#!/usr/bin/env bash
set -euo pipefail

top=$1
filelist=$2
outdir=$3
models=$4
libs=$5

mkdir -p "$outdir"
status=0

# READ WITH MACRO LIBERTY
lib_args=()
for lib in $libs; do
  [ -r "$lib" ] || { echo "elab: missing Liberty file $lib" >&2; exit 1; }
  lib_args+=(--lib "$lib")
done
gatesyn elab --top "$top" "${lib_args[@]}" -o "$outdir/$top.elab.v" -f "$filelist" \
  >"$outdir/elab.log" 2>&1 || status=1

# STRUCTURAL RULES
# The macro models are trusted and their modules kept as black boxes, so only our logic is judged.
lint_args=()
for model in $models; do
  lint_args+=(--ours "$model" --blackbox "$(basename "$model" .v)")
done
gatesyn lint --top "$top" --rules chip --no-latches "${lint_args[@]}" -f "$filelist" \
  >"$outdir/lint.log" 2>&1 || status=1

# Warnings count as findings too, because the tool exits 0 on them.
for log in "$outdir/elab.log" "$outdir/lint.log"; do
  if grep -E '^(Warning|Error|Fatal)' "$log" >/dev/null; then
    grep -E '^(Warning|Error|Fatal)' "$log"
    status=1
  fi
done

if [ $status -ne 0 ]; then
  echo "elab: FAIL (logs in $outdir)"
else
  echo "elab: PASS"
fi
exit $status
