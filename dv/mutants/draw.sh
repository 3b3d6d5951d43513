#!/usr/bin/env bash
# Draws mutant lines across the units with shuf and appends their rows to the mutant table.
# Usage: draw.sh UNIT COUNT_CONTROL COUNT_DATA TEST [SEED]
set -euo pipefail
unit=$1 want_control=$2 want_data=$3 test=$4 seed=${5:-1}
table=dv/mutants/mutants.tsv

# Fixed operator list, tried in this order on a drawn line
old_ops=(' == ' ' != ' ' && ' ' || ' ' >= ' ' > ' ' < ' ' + ' ' - ' "1'b1" "1'b0" '!')
new_ops=(' != ' ' == ' ' || ' ' && ' ' > ' ' >= ' ' >= ' ' - ' ' + ' "1'b0" "1'b1" '')
negation='!([a-z(])'
control_words='valid|ready|state|busy|idle|pending|full|empty|start|done|squash|overflow|admit|drop|commit|tick|last|credit|hold|stall|wait'

# Body lines of the unit: after the port list, before the first assertion or the simulation-only
# block, not comments or declarations
candidates() {
  for file in rtl/"$unit"/*.sv; do
    awk -v file="$file" '
      /^\);/ { body = 1; next }
      /ifndef SYNTHESIS|assert property/ { body = 0 }
      body && !/^[[:space:]]*\/\// && !/^[[:space:]]*(logic|localparam|typedef|input|output|import)/ {
        print file "\t" FNR "\t" $0
      }' "$file"
  done
}

mutate() {
  local text=$1 index old new
  for index in "${!old_ops[@]}"; do
    old=${old_ops[$index]}
    new=${new_ops[$index]}
    if [ "$old" = '!' ]; then
      if [[ $text =~ $negation ]]; then
        printf '%s\n' "${text/!${BASH_REMATCH[1]}/${BASH_REMATCH[1]}}"
        return 0
      fi
    elif [[ $text == *"$old"* ]]; then
      printf '%s\n' "${text/"$old"/"$new"}"
      return 0
    fi
  done
  return 1
}

[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' > "$table"
removed=dv/mutants/removed.tsv
[ -f "$removed" ] || printf 'id\tfile\tline\treason\n' > "$removed"
# Ids are never reused, so the next one follows the highest ever drawn
last_id=$(tail -q -n +2 "$table" "$removed" | cut -f1 | tr -d 'M' | sort -n | tail -1)
next_id=$(( 10#${last_id:-0} + 1 ))

draw_class() {
  local class=$1 want=$2 got=0 file line text mutated
  while IFS=$'\t' read -r file line text; do
    [ "$got" -lt "$want" ] || break
    if [ "$class" = control ]; then
      [[ $text =~ $control_words ]] || continue
    else
      [[ $text =~ $control_words ]] && continue
    fi
    cut -f4,5 "$table" | grep -qx "$file"$'\t'"$line" && continue
    cut -f2,3 "$removed" | grep -qx "$file"$'\t'"$line" && continue
    mutated=$(mutate "$text") || continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$file" "$line" \
      "$(echo "$text" | sed 's/^ *//')" "$(echo "$mutated" | sed 's/^ *//')" "$test" >> "$table"
    next_id=$((next_id + 1))
    got=$((got + 1))
  done < <(candidates | shuf --random-source=<(yes "$seed"))
  [ "$got" -eq "$want" ] || { echo "draw.sh: only $got $class lines in $unit" >&2; exit 1; }
}

draw_class control "$want_control"
draw_class data "$want_data"
