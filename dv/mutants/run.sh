#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
build=$root/${BUILD:-build}
out=$build/mutants
tests=dv/tests/cases/tests.txt
known=dv/tests/cases/known_issues.txt

# Every copy shares one compiler cache, which the first row of each binary
# fills. The copies are built without coverage, because line coverage triples
# Verilator's own time on the top level and no row reads coverage data.
export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$build/ccache} CCACHE_BASEDIR=$root CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

# Verilator numbers its DFG temporaries across the whole design, so one changed
# line renames them in the class header and every C++ file compiles again. The
# copies are built without DFG, which keeps a rebuild to the files that the
# mutant changes. The top-level testbench stays at -O0, because the rows run
# only short tests of the small build and every rebuild compiles again.
verilator=${VERILATOR:-verilator}
copy_make() {
  local start=$SECONDS status
  timeout 3600 make -C "$dir" --no-print-directory BUILD=build JOBS=1 COVERAGE=0 CC="ccache gcc" TB_OPT=-O0 \
    VERILATOR="$verilator -fno-dfg" QR_JOBS=1 IRC_JOBS=1 LLR_JOBS=1 "$@"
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

# A kill is a failed run whose log shows the failure: a check, an assertion or
# the cycle watchdog. A wall-clock time-out or a run that stops without either
# verdict decides nothing.
failure_lines='^TEST FAILED|Assertion failed|%Fatal'
verdict() {
  local status=$1 run_log=$2
  if [ "$status" -eq 124 ]; then
    outcome=timeout
  elif [ "$status" -eq 0 ] && grep -qE '^(TEST PASSED|1 passed, 0 failed)' "$run_log"; then
    outcome=passed
  elif grep -qE "$failure_lines" "$run_log"; then
    outcome=failed
  else
    outcome=unclear
  fi
}

run_top() {
  local name=${1%%.*} bin status
  bin=$(top_build "$1")
  outcome=known
  listed_known "$name.$bin" && return
  outcome=build
  [ -x "$dir/build/tb/$bin/Vtbr_tb" ] || copy_make "tb-$bin" >> "$log" 2>&1 || return
  timeout 1800 "$dir/build/tb/$bin/Vtbr_tb" +TEST="$name" +verilator+rand+reset+2 \
    > "$dir/$name.$bin.log" 2>&1
  status=$?
  verdict $status "$dir/$name.$bin.log"
}

# bench:PATH[:ARGS] names the binary build/PATH/Vtbr_<unit>_tb, Vtbr_fv_tb for formal/sva
bench_binary() {
  local path=${1#bench:} unit
  path=${path%%:*}
  unit=${path%%/*}
  [ "$unit" = formal ] && unit=fv
  echo "build/$path/Vtbr_${unit}_tb"
}

run_bench() {
  local spec=${1#bench:} path args bin status
  path=${spec%%:*}
  args=
  [ "$path" = "$spec" ] || args=${spec#*:}
  bin=$(bench_binary "$1")
  outcome=build
  copy_make "$bin" >> "$log" 2>&1 || return
  # shellcheck disable=SC2086
  timeout 1800 "$dir/$bin" +verilator+rand+reset+2 $args > "$dir/bench.log" 2>&1
  status=$?
  verdict $status "$dir/bench.log"
}

# The binary that a row builds first, whose C++ the other rows of that binary
# find in the cache. A make target may build anything.
row_binary() {
  local test=$1 name
  case $test in
    equiv | equiv:*) echo - ;;
    top:*)
      name=${test#top:}
      echo "tb-$(top_build "${name%%,*}")"
      ;;
    suite:top-small) echo tb-small ;;
    bench:*) bench_binary "$test" ;;
    *) echo '*' ;;
  esac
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
        case $outcome in
          passed | known) ;;
          failed) status=killed catcher=top:$name && break ;;
          build) status=build && break ;;
          timeout) status=timeout catcher=top:$name && break ;;
          *) status=unclear catcher=top:$name && break ;;
        esac
      done
      ;;
    bench:*)
      run_bench "$test"
      case $outcome in
        passed) ;;
        failed) status=killed catcher=$test ;;
        build) status=build ;;
        timeout) status=timeout catcher=$test ;;
        *) status=unclear catcher=$test ;;
      esac
      ;;
    *)
      # The target builds and runs in one step, so its time is not split, and
      # only a failure line of a test tells a kill from a build error.
      copy_make "$test" >> "$log" 2>&1
      result=$?
      build_time=-
      if [ $result -eq 0 ]; then
        status=survived
      elif [ $result -eq 124 ]; then
        status=timeout catcher=$test
      elif grep -qE "$failure_lines" "$log"; then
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
rm -f "$out"/*.result
start=$(date +%s)
# Tabs become a separator that read does not merge, because a row may leave a field empty
grep -v '^#' dv/mutants/mutants.tsv | awk -F'\t' 'NR > 1' | tr '\t' '\037' |
  while IFS=$'\037' read -r id file line text class old new test waiver; do
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then continue; fi
    printf '%s\037%s\037%s\037%s\037%s\037%s\037%s\037%s\n' "$id" "$file" "$line" "$text" "$old" "$new" \
      "$test" "$(row_binary "$test")"
  done > "$out/rows"

# ORDER
# No unmodified copy is built. The first row of each binary goes first and
# fills the cache, top-level binaries ahead of unit benches because they
# build longest. Then come make targets, proofs, top-level rows and unit
# bench rows, so the short rows end the stage and no core idles.
awk -F'\037' '{
  if ($8 != "-" && $8 != "*" && !($8 in first)) { first[$8] = 1; rank = ($8 ~ /^tb-/) ? 0 : 1 }
  else if ($8 == "*") rank = 2
  else if ($8 == "-") rank = 3
  else if ($8 ~ /^tb-/) rank = 4
  else rank = 5
  print rank "\037" $0
}' "$out/rows" | sort -s -t $'\037' -k1,1n | cut -d $'\037' -f 2- > "$out/order"

# SCHEDULE
# A row starts once the first row of its binary has finished, and a make
# target once every first row has. The first ready row in order takes a free job.
declare -A binary_state priming
mapfile -t pending < "$out/order"
first_binaries=$(cut -d $'\037' -f 8 "$out/order" | grep -vx -e - -e '\*' | sort -u)
running=0
while [ ${#pending[@]} -gt 0 ] || [ $running -gt 0 ]; do
  waiting=()
  for row in "${pending[@]}"; do
    IFS=$'\037' read -r id file line text old new test binary <<< "$row"
    ready=0
    if [ $running -ge "$jobs" ]; then
      ready=0
    elif [ "$binary" = - ] || [ "${binary_state[$binary]:-}" = done ]; then
      ready=1
    elif [ "$binary" = '*' ]; then
      ready=1
      for other in $first_binaries; do
        [ "${binary_state[$other]:-}" = done ] || ready=0
      done
    elif [ -z "${binary_state[$binary]:-}" ]; then
      ready=2
    fi
    if [ $ready -eq 0 ]; then
      waiting+=("$row")
      continue
    fi
    bash dv/mutants/run.sh --one "$id" "$file" "$line" "$text" "$old" "$new" "$test" > "$out/$id.result" &
    running=$((running + 1))
    if [ $ready -eq 2 ]; then
      binary_state[$binary]=building
      priming[$!]=$binary
    fi
  done
  pending=("${waiting[@]}")
  if [ $running -gt 0 ]; then
    wait -n -p finished
    running=$((running - 1))
    if [ -n "${priming[$finished]:-}" ]; then
      binary_state[${priming[$finished]}]=done
    fi
  fi
done
cat "$out"/M*.result 2> /dev/null | sort > "$out/results.tsv"
cat "$out/results.tsv"

count() {
  awk -F'\t' -v s="$1" '$2 == s' "$out/results.tsv" | wc -l
}
killed=$(count killed)
equivalent=$(count equivalent)
lost=$(($(count build) + $(count gone)))
undecided=$(($(count timeout) + $(count unclear)))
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
[ "$undecided" -eq 0 ] || echo "a time-out or a run without a verdict is no kill, see the row's log in $out"
echo "mutants: $killed killed, $equivalent proved equivalent, $unwaived survived, $waived waived," \
  "$lost did not build or lost their line, $undecided undecided, $(($(date +%s) - start)) s"
[ "$unwaived" -eq 0 ] && [ "$waived" -le 2 ] && [ "$lost" -eq 0 ] && [ "$undecided" -eq 0 ] &&
  [ "$killed" -gt 0 ] && [ "$(wc -l < "$out/results.tsv")" -eq "$(wc -l < "$out/rows")" ]
