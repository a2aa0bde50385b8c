#!/usr/bin/env bash
# usage: dv/mutants/prove.sh ID [TABLE]
# proves with eqy that a row leaves its module equivalent to the design; other modules are black boxes
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
table=${2:-$root/dv/mutants/table.tsv}
source "$root/dv/mutants/locate.sh"
IFS=$'\t' read -r _ file hint old new _ < <(awk -F '\t' -v id="$id" '!/^#/ && $1 == id' "$table")
[ -n "${file:-}" ] || { echo "$id: not in the table" >&2; exit 1; }
line=$(locate_line "$root/$file" "$hint" "$old") || { echo "$id: $file near line $hint: $line" >&2; exit 1; }
work=$root/build/mutants/proof-$id
rm -rf "$work"
mkdir -p "$work"
NEW=$new awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' "$root/$file" >"$work/gate.v"
top=$(awk '/^module /{ print $2; exit }' "$root/$file")

# black boxes
for other in "$root"/rtl/hl_*.v; do
  [ "$other" = "$root/$file" ] || echo "read_verilog -lib -sv -I $root/rtl $other"
done >"$work/boxes.ys"

# registers become explicit logic before matching, because the plain sat strategy
# passed a changed reset value and an inverted next state

# loop variables hold their final count, which no logic reads
nomatch=$(sed -n 's/^ *integer \([a-z_0-9, ]*\);.*/\1/p' "$root/$file" | tr ', ' '\n\n' | grep . |
  sed 's/.*/gold-nomatch &\ngate-nomatch &/')

cat >"$work/proof.eqy" <<END
[gold]
read_verilog -sv -I $root/rtl $root/$file
script $work/boxes.ys
prep -top $top
async2sync
dffunmap
clk2fflogic

[gate]
read_verilog -sv -I $root/rtl $work/gate.v
script $work/boxes.ys
prep -top $top
async2sync
dffunmap
clk2fflogic

[match *]
$nomatch

[strategy sat]
use sat
depth 5
END

cd "$work"
if eqy -f proof.eqy -j 2 >eqy.log 2>&1 && grep -q 'Successfully proved designs equivalent' eqy.log; then
  echo "$id proven equivalent"
else
  echo "$id not proven ($work/eqy.log)"
  exit 1
fi
