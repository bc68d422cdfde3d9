#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
# the codec's rows (m..) and the reprojection engine's rows (r..)
tables=("$root/dv/mutants/mutants.tsv" "$root/dv/mutants/reproject.tsv")
build=$(cd "$root" && realpath -m "${BUILD:-build}")
python=$(cd "$root" && realpath -m "${PYTHON:-$build/venv/bin/python}")
out=$build/mutants
# Each run peaks near 0.6 GB of memory, so the parallel count is capped at one per free gigabyte.
jobs=${JOBS:-$(nproc)}
memory_jobs=$(awk '/^MemAvailable:/ { n = int($2 / 1048576); print (n < 1 ? 1 : n) }' /proc/meminfo)
[ "$jobs" -le "$memory_jobs" ] || jobs=$memory_jobs
case_timeout=${MUTANT_TIMEOUT:-600}

rows() {
  awk -F'\t' -v select="$1" '!/^#/ && $1 != "id" && (select == "all" || (select == "ci" && $10 == "yes") || $1 == select)' "${tables[@]}"
}

run_one() {
  local id=$1 unit kind file line operator old new test ci rest
  IFS=$'\t' read -r id unit kind file line operator old new test ci rest < <(rows "$id")
  local copy=$out/$id
  rm -rf "$copy" && mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$root/syn" "$copy/"

  # Edits above a row move its line, so the old text is looked up nearest to the recorded line.
  # The row's line is gone only when the text is nowhere in the file.
  line=$(OLD_LINE=$line OLD_TEXT=$old awk '
    { text = $0; sub(/^ */, "", text); sub(/ *$/, "", text) }
    text == ENVIRON["OLD_TEXT"] {
      distance = NR - ENVIRON["OLD_LINE"]; if (distance < 0) distance = -distance
      if (best == "" || distance < best) { best = distance; found = NR }
    }
    END { print found }' "$copy/$file")
  if [ -z "$line" ]; then
    printf '%s\tline gone\t%s\n' "$id" "$test" > "$copy/result"
    return
  fi
  OLD_LINE=$line NEW_TEXT=$new awk '
    NR == ENVIRON["OLD_LINE"] { match($0, /^ */); print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]; next }
    { print }' "$copy/$file" > "$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"

  # A test named test-<unit> is a unit target that ends with its own tally, and any other name is
  # a top-level case.
  if [[ $test == test-* ]]; then
    timeout "$case_timeout" make -C "$copy" -s --no-print-directory "$test" BUILD="$copy/build" \
      PYTHON="$python" JOBS=1 > "$copy/run.log" 2>&1
    local rc=$? tally result
    tally=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$copy/run.log" | tail -n 1)
    if [ $rc -eq 124 ]; then
      result=time-out
    elif [ -z "$tally" ]; then
      if grep -q '%Error' "$copy/run.log"; then result=no-build; else result=no-run; fi
    elif [ $rc -eq 0 ] && [[ $tally == *" 0 failed" ]]; then
      result=survived
    else
      result=killed
    fi
    printf '%s\t%s\t%s\n' "$id" "$result" "$test" > "$copy/result"
    return
  fi

  # The cases are short, so the model is compiled without optimization and without coverage
  # counters to save build time. A wall-clock time-out is no kill, but the testbench watchdog is.
  # A reprojection row runs a case of that block.
  local target=case-$test
  [[ $id == r* ]] && target=case-rp-$test
  make -C "$copy" -s --no-print-directory "$target" BUILD="$copy/build" PYTHON="$python" \
    JOBS=1 DV_BUILD_JOBS=1 RP_BUILD_JOBS=1 RP_JOBS=1 DV_COVERAGE=no \
    DV_CASE_TIMEOUT="$case_timeout" RP_CASE_TIMEOUT="$case_timeout" \
    DV_OPT_FAST=-O0 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 > "$copy/run.log" 2>&1
  local result
  if grep -q "^PASS $test\$" "$copy/run.log"; then
    result=survived
  elif grep -q "^FAIL $test: build" "$copy/run.log"; then
    result=no-build
  elif grep -q "^FAIL $test: time-out" "$copy/run.log"; then
    result=time-out
  elif grep -q "^FAIL $test: case generation" "$copy/run.log"; then
    result=no-run
  elif grep -q "^FAIL $test" "$copy/run.log"; then
    result=killed
  else
    result=no-run
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$test" > "$copy/result"
}

# Only the result, the log and the mutated line are kept, so that the disk holds one build per job.
finish_one() {
  local copy=$out/$1
  [ -d "$copy/rtl" ] && diff -r "$root/rtl" "$copy/rtl" > "$copy/mutant.diff"
  rm -rf "$copy/rtl" "$copy/dv" "$copy/syn" "$copy/build" "$copy/Makefile"
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  finish_one "$2"
  exit 0
fi

# make runs the rows as jobs of its own with --one, then asks for the tally only
mode=run
case "${1:-}" in
  --list | --tally) mode=${1#--}; shift ;;
esac
select=${1:-all}
ids=$(rows "$select" | cut -f1)
[ -n "$ids" ] || { echo "no mutants selected"; exit 1; }
if [ $mode = list ]; then
  echo $ids
  exit 0
fi
if [ $mode = run ]; then
  [ -x "$python" ] || { echo "no python at $python"; exit 1; }
  mkdir -p "$out"
  printf '%s\n' $ids | xargs -P "$jobs" -I{} "$0" --one {}
fi

passed=0
failed=0
: > "$out/results.tsv"
for id in $ids; do
  if [ -f "$out/$id/result" ]; then
    cat "$out/$id/result" >> "$out/results.tsv"
  else
    printf '%s\tno-run\t-\n' "$id" >> "$out/results.tsv"
  fi
done
while IFS=$'\t' read -r id result test; do
  printf '%-4s %-9s %s\n' "$id" "$result" "$test"
  if [ "$result" = killed ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    # A row that was not killed shows why, from the end of its log.
    [ -f "$out/$id/run.log" ] && tail -n 8 "$out/$id/run.log" | sed 's/^/     | /'
  fi
done < "$out/results.tsv"
echo "$passed passed, $failed failed"
test "$failed" -eq 0
