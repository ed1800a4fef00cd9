#!/usr/bin/env bash
# Checks whether a surviving mutant is equivalent to the original module with
# Yosys's equivalence passes (equiv_simple, then equiv_induct).
# Usage: dv/mutants/equiv.sh ID
set -uo pipefail
cd "$(dirname "$0")/../.."
id=${1:?id}
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "$id: no such row"; exit 2; }
IFS=$'\t' read -r _ file line _ old new _ _ <<< "$row"
module=$(basename "$file" .sv)
dir=${BUILD:-build}/mutants/equiv-$id
rm -rf "$dir"
mkdir -p "$dir/gate"
cp "$file" "$dir/gate/"
python3 dv/mutants/mutate.py "$dir/gate/$(basename "$file")" "$line" "$old" "$new" || { echo "$id: line gone"; exit 2; }
others=$(grep -v '^+' rtl/tbr_large.f | grep -vx "$file" | grep -v tbr_top.sv | tr '\n' ' ')
defines=$(grep '^+define+' rtl/tbr_large.f | sed 's/^+define+/-D /' | tr '\n' ' ')
cat > "$dir/equiv.ys" <<YS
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
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
YS
if TMPDIR=/tmp timeout 900 yosys -q -l "$dir/equiv.log" "$dir/equiv.ys" > /dev/null 2>&1; then
  echo "$id: equivalent ($(grep -m1 'Of those cells' "$dir/equiv.log" | sed 's/^ *//'))"
else
  echo "$id: not proven equivalent, see $dir/equiv.log"
  exit 1
fi
