#!/usr/bin/env bash
# usage: dv/mutants/run.sh [TABLE [ID...]]
# MUTANT_JOBS rows run at once, each in its own copy of rtl/, for at most MUTANT_TIMEOUT seconds
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$(realpath "${1:-$root/dv/mutants/table.tsv}")
shift || true
wanted=" $* "
waivers=$root/dv/mutants/waivers.tsv
known=$root/dv/mutants/known.tsv
proofs=$root/dv/mutants/proofs/proofs.tsv
export root table waivers proofs
export timeout_seconds=${MUTANT_TIMEOUT:-900}
export out=${MUTANT_OUT:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
cd "$root"
source "$root/dv/mutants/locate.sh"

rows() {
  awk -F '\t' '!/^#/ && $1 != "id" && NF > 0' "$table"
}

row_field() {
  rows | awk -F '\t' -v id="$1" -v field="$2" '$1 == id { print $field }'
}

mirror() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$1/rtl"
  for item in dv tools syn Makefile; do
    ln -s "$root/$item" "$1/$item"
  done
}

# runs one test in a copy and prints its verdict
# a failure counts as a kill only when a check in the testbench or the reference model failed
run_test() {
  local code=0
  timeout -k 10 "$timeout_seconds" env -u MAKEFLAGS -u MFLAGS make -s -C "$1" "test-$2" \
    WORK=build/work >"$1/test.log" 2>&1 || code=$?
  if [ $code -eq 0 ]; then
    echo pass
  elif [ $code -eq 124 ] || [ $code -eq 137 ]; then
    echo timeout
  elif find "$1/build/work" -name sim.log -exec grep -qE '^(ERROR|FATAL|%Error|%Fatal): |^TEST FAILED' {} \; -print 2>/dev/null | grep -q .; then
    echo fail
  elif find "$1/build/work" -name model.log -exec grep -q '^refmodel FAIL' {} \; -print 2>/dev/null | grep -q .; then
    echo fail
  else
    echo build-error
  fi
}

run_base() {
  mirror "$out/base-$1"
  run_test "$out/base-$1" "$1" >"$out/base-$1.result"
}

# the row's line is found by its old text, and the table's line number only
# picks the nearest of several matches
run_row() {
  local id=$1 file hint old new test_name work=$out/$1 result line
  IFS=$'\t' read -r _ file hint old new test_name _ < <(rows | awk -F '\t' -v id="$id" '$1 == id')
  if ! line=$(locate_line "$root/$file" "$hint" "$old"); then
    case $line in
      *ambiguous*) result=text-ambiguous ;;
      *) result=text-missing ;;
    esac
    echo "$line" >"$out/$id.reason"
    echo "$result" >"$out/$id.result"
    echo "$id $result ($file near line $hint: $line)"
    return
  fi
  echo "$line" >"$out/$id.line"
  mirror "$work"
  if [ "$(cat "$out/base-$test_name.result")" != pass ]; then
    result=baseline-fails
  else
    NEW=$new awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' "$root/$file" >"$work/$file"
    if ! env -u MAKEFLAGS -u MFLAGS make -s -C "$work" elab >"$work/build.log" 2>&1; then
      result=build-error
    else
      result=$(run_test "$work" "$test_name")
      case $result in
        pass) result=survived ;;
        fail) result=killed ;;
      esac
      if [ "$result" = survived ] && grep -qP "^$id\t" "$proofs"; then
        result=survived-unproven
        MUTANT_OUT=$out MUTANT_TABLE=$table "$root/dv/mutants/miter.py" "$id" >"$work/proof.log" 2>&1 && result=proven
      fi
    fi
  fi
  echo "$result" >"$out/$id.result"
  echo "$id $result ($file:$line, $test_name)"
}
export -f rows mirror run_test run_base run_row locate_line

all_ids=$(rows | awk -F '\t' '{ print $1 }')
[ -n "$all_ids" ] || { echo "no rows in $table" >&2; exit 1; }
if [ "$wanted" != "  " ]; then
  for id in $wanted; do
    grep -qx "$id" <<<"$all_ids" || { echo "$id: not in $table" >&2; exit 1; }
  done
  all_ids=$(for id in $all_ids; do case $wanted in *" $id "*) echo "$id" ;; esac; done)
fi
mkdir -p "$out"
rm -f "$out"/*.result "$out"/*.reason "$out"/*.line

# a row whose old text was removed from the design stays in the table with
# status line-gone and is not run, as long as the text is really gone
# a row whose fault did not build when it was drawn stays as no-build, not run
ids=""
gone_ids=""
no_build_ids=""
for id in $all_ids; do
  case $(row_field "$id" 7) in
    line-gone) gone_ids="$gone_ids $id" ;;
    no-build) no_build_ids="$no_build_ids $id" ;;
    *) ids="$ids $id" ;;
  esac
done
ids=$(tr ' ' '\n' <<<"$ids" | grep . || true)

# the unchanged design must pass each named test first
if [ -n "$ids" ]; then
  tests=$(for id in $ids; do row_field "$id" 6; done | sort -u)
  echo "$tests" | xargs -P "$jobs" -I{} bash -c 'run_base "$1"' _ {}
  echo "$ids" | xargs -P "$jobs" -I{} bash -c 'run_row "$1"' _ {} || true
fi

killed=0
survived=0
known_count=0
waived=0
proven=0
gone=0
other=0
for id in $gone_ids; do
  file=$(row_field "$id" 2)
  if [ -f "$root/$file" ] && grep -qxF -- "$(row_field "$id" 4)" "$root/$file"; then
    echo "$id line-gone, but its old text is still in $file"
    other=$((other + 1))
  else
    echo "$id line-gone (not run)"
    gone=$((gone + 1))
  fi
done
no_build=0
for id in $no_build_ids; do
  echo "$id no-build (not run)"
  no_build=$((no_build + 1))
done
for id in $ids; do
  result=$(cat "$out/$id.result" 2>/dev/null || echo missing)
  if [ "$result" = survived ] && [ -f "$waivers" ] && grep -qP "^$id\t\S" "$waivers"; then
    result=waived
  elif [ "$result" = survived ] && [ -f "$known" ] && grep -qP "^$id\t\S" "$known"; then
    result=survived-known
  fi
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived | survived-unproven) survived=$((survived + 1)) ;;
    survived-known) known_count=$((known_count + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    proven) proven=$((proven + 1)) ;;
    *)
      other=$((other + 1))
      reason=""
      [ -f "$out/$id.reason" ] && reason=": $(cat "$out/$id.reason")"
      echo "$id $result$reason"
      ;;
  esac
  line=$(cat "$out/$id.line" 2>/dev/null || row_field "$id" 3)
  awk -F '\t' -v OFS='\t' -v id="$id" -v line="$line" -v status="$result" \
    '!/^#/ && $1 == id { $3 = line; $7 = status } { print }' "$table" >"$table.tmp"
  mv "$table.tmp" "$table"
done

echo "$proven survivors proven equivalent by dv/mutants/miter.py"
[ $known_count -eq 0 ] || echo "$known_count survivors listed as known issues in $known"
[ $no_build -eq 0 ] || echo "$no_build rows not run because their fault did not build when drawn (status no-build)"
[ $gone -eq 0 ] || echo "$gone rows not run because their line was removed from the design (status line-gone)"
echo "$killed killed, $survived survived, $waived waived, $other not run to a verdict"
[ $survived -eq 0 ] && [ $other -eq 0 ]
