#!/usr/bin/env bash
set -u
list=$1 kind=$2 build=$3 known=$4 jobs=$5 limit=$6
results=$build/tb/results
logs=$build/tb/logs
coverage=$build/cov/$kind
mkdir -p "$results" "$logs" "$coverage"
rm -f "$results"/* "$coverage"/*
touch "$coverage/started"
cp "$list" "$coverage/list"

# The simulator prints through stdio, which buffers a redirected stdout in
# blocks. Line buffering keeps every finished line of a run that the time
# limit kills.
run_one() {
  local test=$1 bin=$2 id=$3 args=$4
  local log=$logs/$id.log why status=0
  if [ -x "$build/tb/$bin/Vtbr_tb" ]; then
    timeout "$limit" stdbuf -oL -eL "$build/tb/$bin/Vtbr_tb" +TEST="$test" $args \
      +verilator+rand+reset+2 +verilator+coverage+file+"$coverage/$id.dat" > "$log" 2>&1 ||
      status=$?
    if [ "$status" -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
      echo "PASS  $id" > "$results/$id"
      return
    fi
  fi
  why=$(grep -m1 '^ERROR\|%Error\|TEST FAILED' "$log" 2> /dev/null | cut -c1-160)
  [ -x "$build/tb/$bin/Vtbr_tb" ] || why="testbench did not build"
  if [ "$status" -eq 124 ]; then
    echo "NOT FINISHED: stopped by the ${limit}s time limit" >> "$log"
    why="not finished, stopped by the ${limit}s time limit${why:+ after: $why}"
  fi
  [ -n "$why" ] || why="no verdict, see $log"
  if grep -q "^$id " "$known" 2> /dev/null; then
    echo "KNOWN $id: $why" > "$results/$id"
  else
    echo "FAIL  $id: $why" > "$results/$id"
  fi
}

# Known issues still run and are reported, but do not fail the run
ids=()
while read -r test bin k args; do
  case "$test" in '' | '#'*) continue ;; esac
  [ "$k" = "$kind" ] || continue
  id=$test.$bin
  [ -n "$args" ] && id=$id.$(echo "$args" | tr -d ' +=' | tr 'A-Z' 'a-z')
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$test" "$bin" "$id" "$args" &
  ids+=("$id")
done < "$list"
wait

pass=0 known_fail=0 hard=0
for id in "${ids[@]}"; do
  line=$(cat "$results/$id" 2> /dev/null || echo "FAIL  $id: no result")
  echo "$line"
  case "$line" in
    PASS*) pass=$((pass + 1)) ;;
    KNOWN*) known_fail=$((known_fail + 1)) ;;
    *) hard=$((hard + 1)) ;;
  esac
done
cat "$results"/* > "$coverage/complete" 2> /dev/null
echo "$known_fail known issues failed as listed in $known"
echo "$pass passed, $hard failed"
[ "$hard" -eq 0 ]
