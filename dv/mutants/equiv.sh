#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
depth=${2:-4}
row=$(grep -v '^#' dv/mutants/mutants.tsv | awk -F'\t' -v id="$id" '$1 == id')
[ -n "$row" ] || { echo "$id: no such row"; exit 2; }
IFS=$'\037' read -r _ file line text _ old new _ _ <<< "${row//$'\t'/$'\037'}"
module=$(basename "$file" .sv)
dir=${BUILD:-build}/mutants/equiv-$id
rm -rf "$dir"
mkdir -p "$dir/gate"
cp "$file" "$dir/gate/"
python3 dv/mutants/mutate.py "$dir/gate/$(basename "$file")" "$line" "$text" "$old" "$new" > /dev/null ||
  { echo "$id: line gone"; exit 2; }
# The signal that the mutated line assigns is expected to differ, so it is
# left unmatched and proved through the logic that reads it.
echo "$text" | sed -E 's/^(assign[[:space:]]+)?([A-Za-z_][A-Za-z0-9_]*).*/\2/' > "$dir/unmatched.txt"

status=0
for build in large small; do
  others=$(grep -v '^+' "rtl/tbr_$build.f" | grep -vx "$file" | grep -v tbr_top.sv | tr '\n' ' ')
  defines="-D SYNTHESIS $(grep '^+define+' "rtl/tbr_$build.f" | sed 's/^+define+/-D /' | tr '\n' ' ')"
  cat > "$dir/$build.ys" << YS
read_slang $defines $others $file --top $module
hierarchy -top $module
proc
flatten
memory -nomap
opt_clean
rename $module gold
design -stash gold
read_slang $defines $others $dir/gate/$(basename "$file") --top $module
hierarchy -top $module
proc
flatten
memory -nomap
opt_clean
rename $module gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist $dir/unmatched.txt gold gate equiv
hierarchy -top equiv
opt_merge
equiv_simple -seq $depth
equiv_induct -seq $depth
equiv_status -assert
YS
  if TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-3600}" yosys -q -l "$dir/$build.log" "$dir/$build.ys" > /dev/null 2>&1; then
    echo "$id: equivalent in the $build build, $depth cycles" \
      "($(grep -m1 'Of those cells' "$dir/$build.log" | sed 's/^ *//'))"
  else
    echo "$id: not proved equivalent in the $build build, see $dir/$build.log"
    status=1
  fi
done
exit $status
