#!/bin/sh
# equiv.sh TOP FOLDER NETLIST STAGES FILE_LIST, with EQUIV_PARAMS, EQUIV_LIBS and EQUIV_CELL_LIBS
set -eu
top=$1
folder=$2
netlist=$3
stages=$4
file_list=$5

# eqcheck refuses inputs in its own folder, so they go one folder below
rm -rf "$folder"
mkdir -p "$folder/in/cells"
cp "$netlist" "$folder/in/net.v"
cp -r "$stages" "$folder/in/stages"

params=""
for assignment in ${EQUIV_PARAMS:-}; do
  params="$params -G $assignment"
done
libs=""
for lib in $EQUIV_LIBS; do
  libs="$libs --lib $lib"
done
gatesyn ref --top "$top" $params $libs -o "$folder/in/ref.v" --findings "$folder/in/findings.txt" \
  -f "$file_list" > "$folder/ref.log" 2>&1

# cell libraries unpacked
cell_libs=""
for lib in $EQUIV_CELL_LIBS; do
  name=$(basename "$lib" .gz)
  case "$lib" in
    *.gz) gzip -dc "$lib" > "$folder/in/cells/$name" ;;
    *) cp "$lib" "$folder/in/cells/$name" ;;
  esac
  cell_libs="$cell_libs${cell_libs:+, }'in/cells/$name'"
done

# an x of the reference may only be relaxed where the findings show one
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$folder/in/findings.txt"; then
  golden_x=dont_care
fi

cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$cell_libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-1800}
report_json: 'report.json'
JOB

cd "$folder"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
tail -5 eqcheck.log
case $status in
  0) echo "EQUIV $top equivalent golden_x=$golden_x" ;;
  1) echo "EQUIV $top not_equivalent" ;;
  2) echo "EQUIV $top undecided" ;;
  *) echo "EQUIV $top refused_or_failed exit=$status" ;;
esac
exit $status
