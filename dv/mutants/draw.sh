#!/usr/bin/env bash
# usage: dv/mutants/draw.sh [-n COUNT] [-s SEED] [-t TEST | -m MAP] [-o TABLE] FILE...
# MAP lines hold a file pattern (extended regex) and the test that covers those files
set -euo pipefail

count=10
seed=1
test_name=unassigned
test_map=""
table=dv/mutants/table.tsv

while getopts "n:s:t:m:o:" option; do
  case $option in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    t) test_name=$OPTARG ;;
    m) test_map=$OPTARG ;;
    o) table=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -gt 0 ] || { echo "no RTL files given" >&2; exit 2; }

# fault operators, each applied to the first match in the line (perl syntax)
names=(and_to_or or_to_and eq_to_ne ne_to_eq lt_to_le gt_to_ge ge_to_gt drop_not drop_invert
  zero_to_one one_to_zero add_to_sub sub_to_add bitand_to_bitor bitor_to_bitand xor_to_or)
patterns=('&&' '\|\|' '==' '!=' ' < ' ' > ' ' >= ' '!(?!=)' '~' "1'b0" "1'b1"
  ' \+ ' ' - ' ' & ' ' \| ' ' \^ ')
replacements=('||' '&&' '!=' '==' ' <= ' ' >= ' ' > ' '' '' "1'b1" "1'b0"
  ' - ' ' + ' ' | ' ' & ' ' | ')

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

[ -f "$table" ] || {
  printf '# deliberate test bugs: each row is applied to a copy of rtl/ by run.sh, never to the design\n' >"$table"
  printf '# a row is found by its old text, line is a hint, and status line-gone keeps a row whose text left the design\n' >>"$table"
  printf 'id\tfile\tline\told\tnew\ttest\tstatus\n' >>"$table"
}

# candidate statements, split into control and data lines
for file in "$@"; do
  awk -v file="$file" '
    {
      text = $0
      sub(/^[ \t]+/, "", text)
      if (text == "" || text ~ /^\/\//) next
      if (text ~ /^(module|endmodule|input|output|inout|parameter|localparam|genvar|integer|function|endfunction|task|endtask|generate|endgenerate|`|\.|\)|end|begin)/) next
      if (text ~ /^(reg|wire)[^=]*;$/) next
      if (text ~ /(^|[^a-z_])(if|case)[ (]|\?|&&|\|\||==|!=/) kind = "control"
      else kind = "data"
      print kind "\t" file "\t" NR "\t" $0
    }' "$file"
done >"$work/lines"

# lines whose text is already in the table are not drawn again
awk -F '\t' '!/^#/ && $1 != "id" { print $2 "\t" $4 }' "$table" >"$work/taken"

: >"$work/candidates"
while IFS=$'\t' read -r kind file line text; do
  grep -qxF -- "$file"$'\t'"$text" "$work/taken" && continue
  applicable=""
  for index in "${!names[@]}"; do
    if PATTERN=${patterns[$index]} perl -ne 'exit(/$ENV{PATTERN}/ ? 0 : 1)' <<<"$text"; then
      applicable="$applicable $index"
    fi
  done
  [ -n "$applicable" ] && printf '%s\t%s\t%s\t%s\t%s\n' "$kind" "$file" "$line" "$applicable" "$text" >>"$work/candidates"
done <"$work/lines"

control_count=$(((count + 1) / 2))
grep -P '^control\t' "$work/candidates" | shuf -n "$control_count" --random-source=<(random_source "$seed-control") >"$work/drawn" || true
data_count=$((count - $(wc -l <"$work/drawn")))
grep -P '^data\t' "$work/candidates" | shuf -n "$data_count" --random-source=<(random_source "$seed-data") >>"$work/drawn" || true

last=$(awk -F '\t' '!/^#/ && $1 != "id" { sub(/^M/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 0 }' "$table")

while IFS=$'\t' read -r kind file line applicable text; do
  last=$((last + 1))
  id=$(printf 'M%03d' "$last")
  index=$(tr ' ' '\n' <<<"$applicable" | grep . | shuf -n 1 --random-source=<(random_source "$seed-$id"))
  name=${names[$index]}
  pattern=${patterns[$index]}
  replacement=${replacements[$index]}
  new=$(PATTERN=$pattern REPLACEMENT=$replacement perl -pe 's/$ENV{PATTERN}/$ENV{REPLACEMENT}/' <<<"$text")
  row_test=$test_name
  if [ -n "$test_map" ]; then
    row_test=$(awk -v file="$file" '!/^#/ && NF == 2 && file ~ ("^" $1 "$") { print $2; exit }' "$test_map")
    [ -n "$row_test" ] || { echo "no test for $file in $test_map" >&2; exit 1; }
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$text" "$new" "$row_test" "new" >>"$table"
  echo "$id $file:$line $name ($kind)"
done <"$work/drawn"
