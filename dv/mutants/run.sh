#!/usr/bin/env bash
# Applies mutants of mutants.tsv to copies of the project and runs their tests.
# Usage: dv/mutants/run.sh [-j JOBS] [ID ...]    (every row when no ID is given)
# A row's test is a unit test target (test-qr), top-level tests (top:NAME,NAME),
# the suite suite:top-small, whose first failing test catches the mutant, or
# equiv for a mutant proved equivalent by dv/mutants/equiv.sh.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
out=$root/${BUILD:-build}/mutants
top_small_suite="smoke regs reject_codes queue_full cnt_clear drop_states reset_mid abort robust corner random perf"

run_top() {
  local dir=$1 name=$2 log=$3 build
  build=$(awk -v n="$name" '$1 == n && $3 == "short" { print $2; exit }' dv/tests/cases/tests.txt)
  [ -n "$build" ] || build=small
  [ -x "$dir/build/tb/$build/Vtbr_tb" ] ||
    make -C "$dir" --no-print-directory BUILD=build "tb-$build" >> "$log" 2>&1 || return 2
  timeout 1200 "$dir/build/tb/$build/Vtbr_tb" +TEST="$name" +verilator+rand+reset+2 > "$dir/$name.log" 2>&1
  grep -q '^TEST PASSED' "$dir/$name.log"
}

# ONE MUTANT
if [ "${1:-}" = --one ]; then
  id=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  dir=$out/$id
  log=$dir/run.log
  catcher=-
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$dir" -xf -
  if ! python3 dv/mutants/mutate.py "$dir/$file" "$line" "$old" "$new"; then
    printf '%s\tgone\t-\n' "$id"
    exit 0
  fi
  status=survived
  case $test in
    equiv)
      if BUILD=$out/equiv-build bash dv/mutants/equiv.sh "$id" > "$log" 2>&1; then status=equivalent; fi
      ;;
    suite:top-small | top:*)
      if [ "${test#top:}" != "$test" ]; then names=${test#top:}; names=${names//,/ }; else names=$top_small_suite; fi
      for name in $names; do
        run_top "$dir" "$name" "$log"
        case $? in
          0) ;;
          2) status=build; break ;;
          *) status=killed; catcher=top:$name; break ;;
        esac
      done
      ;;
    *)
      if make -C "$dir" --no-print-directory BUILD=build "$test" > "$log" 2>&1; then
        status=survived
      elif grep -qE 'TEST FAILED|Assertion failed|mismatch|FAIL' "$log"; then
        status=killed
        catcher=$test
      else
        status=build
      fi
      ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$status" "$catcher"
  rm -rf "$dir/build"
  exit 0
fi

# ALL LISTED MUTANTS
jobs=1
if [ "${1:-}" = -j ]; then
  jobs=$2
  shift 2
fi
mkdir -p "$out"
awk -F'\t' 'NR > 1' dv/mutants/mutants.tsv |
  while IFS=$'\t' read -r id file line class old new test waiver; do
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then continue; fi
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done |
  xargs -0 -n 6 -P "$jobs" bash dv/mutants/run.sh --one | tee "$out/results.tsv"

killed=$(awk -F'\t' '$2 == "killed"' "$out/results.tsv" | wc -l)
other=$(awk -F'\t' '$2 == "build" || $2 == "gone"' "$out/results.tsv" | wc -l)
equivalent=$(awk -F'\t' '$2 == "equivalent"' "$out/results.tsv" | wc -l)
waived=0
unwaived=0
for id in $(awk -F'\t' '$2 == "survived" { print $1 }' "$out/results.tsv"); do
  reason=$(awk -F'\t' -v id="$id" '$1 == id { print $8 }' dv/mutants/mutants.tsv)
  if [ -n "$reason" ]; then
    echo "$id survives, waived: $reason"
    waived=$((waived + 1))
  else
    echo "$id survives"
    unwaived=$((unwaived + 1))
  fi
done
echo "mutants: $killed killed, $equivalent proved equivalent, $unwaived survived, $waived waived, $other did not build or lost their line"
[ "$unwaived" -eq 0 ] && [ "$waived" -le 2 ] && [ "$killed" -gt 0 ]
