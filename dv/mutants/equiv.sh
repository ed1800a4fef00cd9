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
unmatched=$(echo "$text" | sed -E 's/^(assign[[:space:]]+)?([A-Za-z_][A-Za-z0-9_]*).*/\2/')

status=0
for build in large small; do
  others=$(grep -v '^+' "rtl/tbr_$build.f" | grep -vx "$file" | grep -v tbr_top.sv | sed "s|^|$PWD/|" | tr '\n' ' ')
  defines="-D SYNTHESIS $(grep '^+define+' "rtl/tbr_$build.f" | sed 's/^+define+/-D /' | tr '\n' ' ')"
  cat > "$dir/$build.eqy" << EQY
[gold]
read_slang $defines $others $PWD/$file --top $module
prep -top $module
memory -nomap

[gate]
read_slang $defines $others $(realpath "$dir/gate/$(basename "$file")") --top $module
prep -top $module
memory -nomap

[match $module]
gold-nomatch $unmatched
gate-nomatch $unmatched

# One partition per module, because a SAT run per net costs more than it saves
[collect *]
group *

[strategy sat]
use sat
depth $depth
EQY
  if TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-3600}" eqy -f -d "$dir/$build" "$dir/$build.eqy" > "$dir/$build.log" 2>&1; then
    echo "$id: equivalent in the $build build, $depth cycles" \
      "($(grep -c "Proved equivalence of partition" "$dir/$build.log") partition groups)"
  else
    echo "$id: not proved equivalent in the $build build, see $dir/$build.log"
    status=1
  fi
done
exit $status
