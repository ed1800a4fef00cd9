#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [-j JOBS] [ID ...]    (every row when no ID is given)
#
# The test of a row is one of:
#   top:NAME[.BUILD][,NAME...]   top-level tests, small build where it has them
#   bench:UNIT/BUILD[:ARGS]      one run of a unit bench (bench:qr/small:+seed=1)
#   suite:top-small              the small build's tests, until one fails
#   equiv[:DEPTH]                an equivalence proof by dv/mutants/equiv.sh
#   TARGET                       any make target (test-qr)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
build=$root/${BUILD:-build}
out=$build/mutants
tests=dv/tests/cases/tests.txt
known=dv/tests/cases/known_issues.txt

# Every copy shares one compiler cache, which an unmodified copy fills first.
# The copies are built without coverage, because line coverage triples
# Verilator's own time on the top level and no row reads coverage data.
export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$build/ccache} CCACHE_BASEDIR=$root CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
copy_make() {
  local start=$SECONDS status
  make -C "$dir" --no-print-directory BUILD=build JOBS=1 COVERAGE=0 CC="ccache gcc" \
    QR_CC="ccache gcc" IRC_CC="ccache gcc" QR_JOBS=1 IRC_JOBS=1 LLR_JOBS=1 "$@"
  status=$?
  build_time=$((build_time + SECONDS - start))
  return $status
}

copy_tree() {
  rm -rf "$dir"
  mkdir -p "$dir/build/tb"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$dir" -xf -

  # The C library of the unmodified testbench is shared, with its dates
  cp -p "$build/tb/libtbc.a" "$dir/build/tb/" 2> /dev/null
}

top_build() {
  local name=$1
  case $name in *.*) echo "${name#*.}" && return ;; esac
  if awk -v n="$name" '$1 == n && $2 == "small" && $3 == "short"' "$tests" | grep -q .; then
    echo small
  else
    echo large
  fi
}

# A test that already fails on the unmodified tree catches nothing
listed_known() {
  grep -q "^$1 " "$known" 2> /dev/null
}

run_top() {
  local name=${1%%.*} bin
  bin=$(top_build "$1")
  listed_known "$name.$bin" && return 3
  [ -x "$dir/build/tb/$bin/Vtbr_tb" ] || copy_make "tb-$bin" >> "$log" 2>&1 || return 2
  timeout 1800 "$dir/build/tb/$bin/Vtbr_tb" +TEST="$name" +verilator+rand+reset+2 \
    > "$dir/$name.$bin.log" 2>&1 &&
    grep -q '^TEST PASSED' "$dir/$name.$bin.log"
}

# bench:PATH[:ARGS] names the binary build/PATH/Vtbr_<unit>_tb
bench_binary() {
  local path=${1#bench:}
  path=${path%%:*}
  echo "build/$path/Vtbr_${path%%/*}_tb"
}

run_bench() {
  local spec=${1#bench:} path args bin
  path=${spec%%:*}
  args=
  [ "$path" = "$spec" ] || args=${spec#*:}
  bin=$(bench_binary "$1")
  copy_make "$bin" >> "$log" 2>&1 || return 2
  # shellcheck disable=SC2086
  timeout 1800 "$dir/$bin" +verilator+rand+reset+2 $args > "$dir/bench.log" 2>&1 &&
    grep -qE '^(TEST PASSED|1 passed, 0 failed)' "$dir/bench.log"
}

# ONE MUTANT
if [ "${1:-}" = --one ]; then
  id=$2 file=$3 line=$4 text=$5 old=$6 new=$7 test=$8
  dir=$out/$id
  log=$dir/run.log
  catcher=-
  start=$SECONDS
  build_time=0
  copy_tree

  if ! at=$(python3 dv/mutants/mutate.py "$dir/$file" "$line" "$text" "$old" "$new" 2>> "$log"); then
    printf '%s\tgone\t-\t%s\n' "$id" "$(tail -1 "$log")"
    exit 0
  fi
  status=survived
  case $test in
    equiv | equiv:*)
      depth=${test#equiv}
      if BUILD=$out/equiv-build bash dv/mutants/equiv.sh "$id" ${depth#:} >> "$log" 2>&1; then
        status=equivalent
      fi
      ;;
    suite:top-small | top:*)
      if [ "$test" = suite:top-small ]; then
        names=$(awk '$2 == "small" && $3 == "short" { print $1 ".small" }' "$tests")
      else
        names=${test#top:}
        names=${names//,/ }
      fi
      for name in $names; do
        run_top "$name"
        case $? in
          0) ;;
          2) status=build && break ;;
          3) ;;
          *) status=killed catcher=top:$name && break ;;
        esac
      done
      ;;
    bench:*)
      run_bench "$test"
      case $? in
        0) ;;
        2) status=build ;;
        *) status=killed catcher=$test ;;
      esac
      ;;
    *)
      # The target builds and runs in one step, so its time is not split
      copy_make "$test" >> "$log" 2>&1
      result=$?
      build_time=-
      if [ $result -eq 0 ]; then
        status=survived
      elif grep -qE 'TEST FAILED|Assertion failed|mismatch|FAIL|fatal' "$log"; then
        status=killed catcher=$test
      else
        status=build
      fi
      ;;
  esac
  printf '%s\t%s\t%s\tline %s\t%s s build, %s s in all\n' "$id" "$status" "$catcher" "$at" \
    "$build_time" "$((SECONDS - start))"
  [ "$status" = build ] || rm -rf "$dir/build"
  exit 0
fi

# ALL LISTED MUTANTS
jobs=1
if [ "${1:-}" = -j ]; then
  jobs=$2
  shift 2
fi
mkdir -p "$out"
start=$(date +%s)
# Tabs become a separator that read does not merge, because a row may leave a field empty
grep -v '^#' dv/mutants/mutants.tsv | awk -F'\t' 'NR > 1' | tr '\t' '\037' |
  while IFS=$'\037' read -r id file line text class old new test waiver; do
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then continue; fi
    printf '%s\037%s\037%s\037%s\037%s\037%s\037%s\n' "$id" "$file" "$line" "$text" "$old" "$new" "$test"
  done > "$out/rows"

# Unmodified copy
# Its binaries are built once, so that every copy finds the C++ of the files
# its mutant leaves alone in the compiler cache.
targets=$(awk -F'\037' '{ print $7 }' "$out/rows" | while read -r test; do
  case $test in
    top:*) for name in ${test//,/ }; do echo "tb-$(top_build "${name#top:}")"; done ;;
    suite:top-small) echo tb-small ;;
    bench:*) bench_binary "$test" ;;
    *) ;;
  esac
done | sort -u)
dir=$out/base
log=$dir/run.log
build_time=0
copy_tree
if [ -n "$targets" ]; then
  # shellcheck disable=SC2086
  copy_make -k -j "$jobs" $targets > "$log" 2>&1 ||
    echo "the unmodified copy did not build every binary, see $log"
  echo "mutants: unmodified copy built in $build_time s"
fi

# The longest rows start first, so no core idles at the end: proofs, then
# make targets, top-level tests and unit benches
awk -F'\037' '{
  weight = 2
  if ($7 ~ /^equiv/) weight = 0
  else if ($7 ~ /^bench:/) weight = 3
  else if ($7 !~ /^(top|suite):/) weight = 1
  print weight "\037" $0
}' "$out/rows" | sort -s -t $'\037' -k1,1n | cut -d $'\037' -f 2- | tr '\037\n' '\0\0' |
  xargs -0 -n 7 -P "$jobs" bash dv/mutants/run.sh --one | sort > "$out/results.tsv"
cat "$out/results.tsv"

count() {
  awk -F'\t' -v s="$1" '$2 == s' "$out/results.tsv" | wc -l
}
killed=$(count killed)
equivalent=$(count equivalent)
lost=$(($(count build) + $(count gone)))
waived=0
unwaived=0
for id in $(awk -F'\t' '$2 == "survived" { print $1 }' "$out/results.tsv"); do
  reason=$(grep -v '^#' dv/mutants/mutants.tsv | awk -F'\t' -v id="$id" '$1 == id { print $9 }')
  if [ -n "$reason" ]; then
    echo "$id survives, waived: $reason"
    waived=$((waived + 1))
  else
    echo "$id survives"
    unwaived=$((unwaived + 1))
  fi
done
[ "$lost" -eq 0 ] || echo "rows that did not build or lost their line leave the table, and new rows are drawn"
echo "mutants: $killed killed, $equivalent proved equivalent, $unwaived survived, $waived waived," \
  "$lost did not build or lost their line, $(($(date +%s) - start)) s"
[ "$unwaived" -eq 0 ] && [ "$waived" -le 2 ] && [ "$lost" -eq 0 ] && [ "$killed" -gt 0 ]
