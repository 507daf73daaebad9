#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the mutant table
#
# Usage: scripts/mutant_draw.sh UNIT TEST COUNT KIND FILE...
# KIND is control or data. Rows are appended, never rewritten.

set -eu
unit=$1
test=$2
count=$3
kind=$4
shift 4
table=dv/mutants/table.tsv
seed_source=$(mktemp)
trap 'rm -f "$seed_source"' EXIT

# Seed shuf from the unit name so a draw can be repeated
printf "%s" "$unit-$kind" | sha256sum > "$seed_source"
for round in $(seq 1 2000); do sha256sum "$seed_source" | head -c 64; done >> "$seed_source"

# List candidate lines: code only, no declarations, comments or assertions
if [ "$kind" = control ]; then
  pattern='(==|!=|&&|\|\||1'"'"'b[01]|[^<]<[^<=]|[^>]>[^>=])'
else
  pattern='( \+ | - |>>>|<<<| \* |\^)'
fi
candidates=$(mktemp)
for file in "$@"; do
  awk -v file="$file" '{ print file "\t" NR "\t" $0 }' "$file"
done | grep -vE $'\t''[[:space:]]*(//|`|logic|localparam|parameter|input|output|typedef|import|module|end|assert|cover|.*_a :)' \
  | grep -v unused | grep -E $'\t'".*$pattern" > "$candidates" || true

shuf -n "$count" --random-source="$seed_source" "$candidates" | while IFS=$'\t' read -r file line text; do
  # Pick the first operator of the fixed list that the line holds
  new=""
  for rule in '==/!=' '!=/==' '&&/||' '||/&&' "1'b1/1'b0" "1'b0/1'b1" ' + / - ' ' - / + ' '>>>/>>' '<<</<<' ' < / <= ' ' > / >= ' ' * / + ' '^/|'; do
    old_op=${rule%%/*}
    new_op=${rule#*/}
    if [[ "$text" == *"$old_op"* ]]; then
      new=${text/"$old_op"/"$new_op"}
      break
    fi
  done
  [ -n "$new" ] || continue
  id=$(( $(awk '!/^#/' "$table" 2>/dev/null | wc -l) + 1 ))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" \
    "$(echo "$text" | sed 's/^[[:space:]]*//')" "$(echo "$new" | sed 's/^[[:space:]]*//')" "$test" >> "$table"
done
rm -f "$candidates"
