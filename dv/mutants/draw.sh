#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:?count}
seed=${2:?seed}
table=dv/mutants/mutants.tsv

# Fixed operator list, tried in order on the right-hand side of the line
ops=(' == @ != ' ' != @ == ' ' && @ || ' ' || @ && ' ' + @ - ' ' - @ + '
     ' < @ <= ' ' > @ >= ' ' <= @ < ' ' >= @ > ' "1'b1@1'b0" "1'b0@1'b1"
     "'0@'1" ' & @ | ' ' | @ & ' '!@')

control_re='valid|ready|state|count|cnt|ptr|last|full|empty|pop|push|abort|stale|slot|busy|done|free|grant|sel|flush|drop|term|retire'

candidates() {
  for f in rtl/tbr_*.sv; do
    # the ten units only: no packages, shared wrappers, top or generated table
    case $f in rtl/*_pkg.sv | rtl/tbr_top.sv | rtl/tbr_ram_1r1w.sv | rtl/tbr_fifo.sv | rtl/tbr_qr_rsqrt.sv) continue ;; esac
    # stop at the assertion section
    awk -v file="$f" '
      /ASSERTIONS/ { exit }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*for[[:space:]]*\(/ { next }
      /(<=|=)[^=]/ && !/(logic|localparam|parameter|typedef|input|output|assert|cover|\$display)/ {
        print file "\t" NR "\t" $0
      }' "$f"
  done
}

apply_op() {
  local text=$1 rhs op old new
  for op in "${ops[@]}"; do
    old=${op%%@*}
    new=${op#*@}
    if [[ $text == *"<="* ]]; then rhs=${text#*<=}; else rhs=${text#*=}; fi
    if [[ $rhs == *"$old"* ]]; then
      printf '%s\t%s\n' "$old" "$new"
      return 0
    fi
  done
  return 1
}

[ -f "$table" ] || printf 'id\tfile\tline\ttext\tclass\told\tnew\ttest\twaiver\n' > "$table"
next=$(( $(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table") + 1 ))
half=$(( count / 2 ))
added_control=0
added_data=0
while IFS=$'\t' read -r file line text; do
  [ $((added_control + added_data)) -ge "$count" ] && break
  class=data
  echo "$text" | grep -qE "$control_re" && class=control
  if [ $class = control ] && [ $added_control -ge $((count - half)) ]; then continue; fi
  if [ $class = data ] && [ $added_data -ge $half ]; then continue; fi
  stripped=$(echo "$text" | sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//')
  awk -F'\t' -v f="$file" -v t="$stripped" '$2 == f && $4 == t' "$table" | grep -q . && continue
  pair=$(apply_op "$text") || continue
  old=${pair%%$'\t'*}
  new=${pair#*$'\t'}
  unit=$(basename "$file" .sv | sed -E 's/^tbr_([a-z]+).*/\1/')
  case $unit in
    qr | rot) test=test-qr ;;
    srch | list) test=test-srch ;;
    llr) test=test-llr ;;
    *) test=suite:top-small ;;
  esac
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next" "$file" "$line" "$stripped" "$class" "$old" "$new" \
    "$test" >> "$table"
  next=$((next + 1))
  if [ $class = control ]; then added_control=$((added_control + 1)); else added_data=$((added_data + 1)); fi
done < <(candidates | shuf --random-source=<(yes "$seed"))
echo "drew $added_control control and $added_data data lines into $table"
