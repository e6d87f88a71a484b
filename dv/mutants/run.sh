#!/usr/bin/env bash
# Apply one mutant of the table to a copy of rtl/ and run its test there.
# Usage: run.sh ID | run.sh --baseline TEST | run.sh --apply ID
# Prints one line: ID RESULT detail, with RESULT one of KILLED, SURVIVED, NOT_BUILT, TIMEOUT,
# NO_VERDICT, NOT_JUDGED or GONE. A baseline run prints PASS or FAIL for the test on the
# unchanged RTL. --apply stops after the mutation and prints APPLIED, for the equivalence proofs.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
build=${MUTANT_BUILD:-$root/build/mutants}
slot_dir=${MUTANT_SLOT_DIR:-$build}
export PYTHON_ENV=${PYTHON_ENV:-$slot_dir/python}
timeout_s=${MUTANT_TIMEOUT:-300}
make_jobs=${MUTANT_MAKE_JOBS:-1}
slots=${MUTANT_SLOTS:-1}
tcache_configs=${MUTANT_TCACHE_CONFIGS:-16-8-64 32-32-128 64-64-256}
ldc_cache_configs=${MUTANT_LDC_CACHE_CONFIGS:-16-32-128 8-8-64 32-8-256}

# A baseline is named after its test, with every character that is not safe in a file or make
# target name replaced (ldc:grid_16@1@w64 runs as baseline-ldc-grid_16.1.w64).
baseline_id() {
  local test=${1//@/.}
  echo "baseline-${test//:/-}"
}

# ROW
apply_only=0
if [ "${1:-}" = "--apply" ]; then
  apply_only=1
  shift
fi
if [ "${1:-}" = "--baseline" ]; then
  test=$2
  id=$(baseline_id "$test")
  file=""
else
  id=$1
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "$id NO_VERDICT no such row in $table"
    exit 2
  fi
  field() { printf "%s\n" "$row" | cut -f"$1"; }
  file=$(field 2)
  line=$(field 3)
  old=$(field 7)
  new=$(field 8)
  test=$(field 9)
fi

dir=$build/$id
rm -rf "$dir"
mkdir -p "$dir"

finish() {
  echo "$id $1 ${2:-}" | tee "$dir/result"
  exit 0
}

# COPY
# Only rtl/ is copied; the rest of the tree is linked, read-only.
cp -r "$root/rtl" "$dir/rtl"
for entry in "$root"/*; do
  name=$(basename "$entry")
  case $name in
    rtl | build) ;;
    *) ln -s "$entry" "$dir/$name" ;;
  esac
done

# BASELINE
# A row whose test did not pass on the unchanged RTL cannot be judged, so it is not run.
if [ -n "$file" ] && [ "$apply_only" -eq 0 ]; then
  baseline=$build/$(baseline_id "$test")/result
  if [ -f "$baseline" ] && ! grep -q '^[^ ]* PASS' "$baseline"; then
    finish NOT_JUDGED "baseline of $test did not pass"
  fi
fi

# MUTATION
# The old text must be on its line. A line that moved with an edit above it is taken at the
# nearest place where its text occurs, and without one the row is gone. Where the text is found
# nowhere as it stands, runs of blanks compare as one, so that a new alignment by the formatter
# keeps the row on its line.
nearest_line() {
  OLD_TEXT="$1" awk -v line="$line" -v squeeze="$2" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
      if (squeeze) gsub(/[ \t]+/, " ", text) }
    text == ENVIRON["OLD_TEXT"] {
      distance = NR > line ? NR - line : line - NR
      if (best == "" || distance < best) { best = distance; where = NR }
    }
    END { print where }' "$target"
}

if [ -n "$file" ]; then
  target=$dir/$file
  if [ ! -f "$target" ]; then
    finish GONE "$file no longer exists"
  fi
  where=$(nearest_line "$old" "")
  if [ -z "$where" ]; then
    where=$(nearest_line "$(printf '%s\n' "$old" | sed -e 's/[[:space:]][[:space:]]*/ /g')" 1)
  fi
  if [ -z "$where" ]; then
    finish GONE "old text no longer in $file"
  fi
  OLD_TEXT="$old" NEW_TEXT="$new" awk -v where="$where" '
    NR == where { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"] }
    { print }' "$target" >"$target.mutated" && mv "$target.mutated" "$target"
  if cmp -s "$target" "$root/$file"; then
    finish NO_VERDICT "mutation left $file unchanged"
  fi
  diff "$root/$file" "$target" >"$dir/mutation.diff"
  [ "$where" = "$line" ] || echo "moved from line $line to $where" >>"$dir/mutation.diff"
fi

if [ "$apply_only" -eq 1 ]; then
  finish APPLIED "$file line $where"
fi

# VERDICT
# A kill needs a failure verdict from the test, a failed assertion or the cycle watchdog,
# which the testbenches report as failures. Anything else that ends a run is not a kill.
verdict() {
  local code=$1 log=$2 pass=$3
  if [ "$code" -eq 124 ]; then
    echo TIMEOUT
  elif grep -qE '^FAIL|Assertion failed|watchdog|Verilog \$stop' "$log"; then
    echo KILLED
  elif [ "$code" -eq 0 ] && grep -qx "$pass" "$log"; then
    echo SURVIVED
  else
    echo NO_VERDICT
  fi
}

# WORK FOLDER
# Rows build and run in one of MUTANT_SLOTS work folders, each held by one row at a time. A work
# folder keeps its compiled testbench objects from row to row, so a row only rebuilds the RTL
# model. The row's RTL replaces the folder's own, and every product of the last build is removed
# first, so that nothing built from another row's RTL can be run.
slot=""
mkdir -p "$slot_dir"
for number in $(seq 1 "$slots"); do
  exec 9>"$slot_dir/slot$number.lock"
  if flock -n 9; then
    slot=$slot_dir/slot$number
    break
  fi
done
if [ -z "$slot" ]; then
  number=$((RANDOM % slots + 1))
  exec 9>"$slot_dir/slot$number.lock"
  flock 9
  slot=$slot_dir/slot$number
fi

mkdir -p "$slot/build"
for entry in "$root"/*; do
  name=$(basename "$entry")
  case $name in
    rtl | build) ;;
    *) ln -sfn "$entry" "$slot/$name" ;;
  esac
done
rm -rf "$slot/rtl"
cp -r "$dir/rtl" "$slot/rtl"
find "$slot/build" -type f ! -path '*/obj*/*' -delete
find "$slot/build" -type f -path '*/obj*/*' -perm -u+x ! -name '*.*' -delete
echo "$id in $slot" >"$dir/slot"

make_in() {
  make --no-print-directory -C "$slot" BUILD=build JOBS="$make_jobs" "$@"
}

case $test in
  unit_*)
    # BUILD AND RUN A UNIT TESTBENCH
    unit_binaries=""
    case $test in
      unit_filter) unit_binaries="build/unit_filter/tb_filter" ;;
      unit_setup_math) unit_binaries="build/unit_setup_math/Vatw_setup_math" ;;
      unit_warp) unit_binaries="build/unit_warp/tb_project build/unit_warp/tb_warp" ;;
    esac
    if [ -n "$unit_binaries" ] && ! make_in $unit_binaries >"$dir/build.log" 2>&1; then
      finish NOT_BUILT "see $dir/build.log"
    fi
    timeout "$timeout_s" make --no-print-directory -C "$slot" BUILD=build \
      TCACHE_UNIT_CONFIGS="$tcache_configs" "$test" </dev/null >"$dir/test.log" 2>&1
    code=$?
    if grep -q "no build (see" "$dir/test.log"; then
      finish NOT_BUILT "see $dir/test.log"
    fi
    result=$(verdict $code "$dir/test.log" "PASS $test")
    ;;
  ldc-unit-cache)
    # BUILD AND RUN THE CORRECTOR'S CACHE TESTBENCH
    # Three builds, which between them take every value of each build parameter once. The seed
    # logs carry the verdicts, since make's own FAIL lines follow a crash as well.
    timeout "$timeout_s" make --no-print-directory -C "$slot" BUILD=build \
      LDC_CACHE_UNIT_CONFIGS="$ldc_cache_configs" "$test" </dev/null >"$dir/test.log" 2>&1
    code=$?
    if grep -q "no build (see" "$dir/test.log"; then
      finish NOT_BUILT "see $dir/test.log"
    fi
    for config in $ldc_cache_configs; do
      for log in "$slot/build/ldc_unit_cache/$config"/seed*.log; do
        [ -f "$log" ] && sed "s|^|$config $(basename "$log" .log): |" "$log"
      done
    done >"$dir/seeds.log"
    sed -n 's/^[^ ]* seed[0-9]*: //p' "$dir/seeds.log" >"$dir/seeds.verdict"
    result=$(verdict $code "$dir/seeds.verdict" "PASS")
    if [ "$result" = SURVIVED ] && ! grep -qx "PASS $test" "$dir/test.log"; then
      result=NO_VERDICT
    fi
    ;;
  ldc:*)
    # BUILD AND RUN A TOP-LEVEL CORRECTOR TEST
    # The entry's testbench path, options and case check come from the corrector's test list,
    # given the entry alone so that the rule for its parameter set is made.
    entry=${test#ldc:}
    name=$(echo "$entry" | cut -d@ -f1)
    seed=$(echo "$entry" | cut -d@ -f2)
    tag=$(echo "$entry" | cut -s -d@ -f3)
    query=$(make --no-print-directory -s -C "$slot" -f Makefile BUILD=build LDC_TESTS="$entry" \
      -f <(printf 'mutant-query:\n\t@echo "$(LDC_TEST_BUILD_%s)"\n' "$tag"
        printf '\t@echo "$(call ldc_entry_tb,%s)"\n' "$entry"
        printf '\t@echo "$(LDC_TEST_ARGS_%s)"\n' "$name"
        printf '\t@echo "$(LDC_TEST_CASE_CHECK_%s)"\n' "$name") mutant-query 2>"$dir/query.log")
    params=$(sed -n 1p <<<"$query")
    tb_path=$(sed -n 2p <<<"$query")
    args=$(sed -n 3p <<<"$query")
    check=$(sed -n 4p <<<"$query")
    if [ -n "$tag" ] && [ -z "$params" ]; then
      finish NO_VERDICT "no parameter set $tag"
    fi
    if [ -z "$tb_path" ]; then
      finish NO_VERDICT "no testbench for $entry (see $dir/query.log)"
    fi
    if ! make_in LDC_TESTS="$entry" "$tb_path" >"$dir/build.log" 2>&1; then
      finish NOT_BUILT "see $dir/build.log"
    fi
    tb=$slot/$tb_path
    if [ ! -x "$tb" ]; then
      finish NOT_BUILT "no testbench at $tb"
    fi
    (cd "$slot" && timeout "$timeout_s" "$tb" --test "$name" --seed "$seed" $args \
      +case="$dir/case" </dev/null >"$dir/test.log" 2>&1)
    code=$?
    result=$(verdict $code "$dir/test.log" "PASS $name")

    # The case check runs in the Python environment of the outer build, made once under a lock.
    if [ "$result" = SURVIVED ] && [ -n "$check" ]; then
      if ! flock "$slot_dir/python.lock" make --no-print-directory -C "$root" python-env \
        >"$dir/python.log" 2>&1; then
        finish NO_VERDICT "$test: the Python environment of its case check was not made"
      fi
      if ! (cd "$slot" && $check "$dir/case" >>"$dir/test.log" 2>&1); then
        echo "FAIL $name: case check failed" >>"$dir/test.log"
        result=KILLED
      fi
    fi
    ;;
  *)
    # BUILD AND RUN A TOP-LEVEL TEST
    name=$(echo "$test" | cut -d@ -f1)
    seed=$(echo "$test" | cut -d@ -f2)
    tag=$(echo "$test" | cut -s -d@ -f3)
    params=""
    if [ -n "$tag" ]; then
      params=$(make --no-print-directory -s -C "$slot" -f Makefile \
        -f <(printf 'print-%%:\n\t@echo $($*)\n') "print-TEST_BUILD_$tag")
      if [ -z "$params" ]; then
        finish NO_VERDICT "no parameter set $tag"
      fi
    fi
    if ! make_in tb $params >"$dir/build.log" 2>&1; then
      finish NOT_BUILT "see $dir/build.log"
    fi
    tb=$(ls "$slot"/build/tb/*/Vatw_top 2>/dev/null | head -n 1)
    if [ ! -x "$tb" ]; then
      finish NOT_BUILT "no testbench in $slot/build/tb"
    fi
    (cd "$slot" && timeout "$timeout_s" "$tb" --test "$name" --seed "$seed" +case="$dir/case" \
      </dev/null >"$dir/test.log" 2>&1)
    code=$?
    result=$(verdict $code "$dir/test.log" "PASS $name")
    ;;
esac

detail=$(grep -m1 -E '^FAIL|Assertion failed|watchdog' "$dir/test.log" | cut -c1-160)
if [ -z "$file" ]; then
  case $result in
    SURVIVED) finish PASS "$test" ;;
    *) finish FAIL "$test: $result ${detail}" ;;
  esac
fi
finish "$result" "$test${detail:+: $detail}"
