#!/usr/bin/env bash
# usage: dv/mutants/run.sh [TABLE [ID...]]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$(realpath "${1:-$root/dv/mutants/table.tsv}")
shift || true
wanted=" $* "
timeout_seconds=${MUTANT_TIMEOUT:-900}
out=$root/build/mutants
cd "$root"

mirror() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl "$1/rtl"
  for item in dv tools syn Makefile; do
    ln -s "$root/$item" "$1/$item"
  done
}

set_status() {
  awk -F '\t' -v OFS='\t' -v id="$1" -v status="$2" '$1 == id { $7 = status } { print }' "$table" >"$table.tmp"
  mv "$table.tmp" "$table"
}

rows=$(awk -F '\t' 'NR > 2 && !/^#/' "$table")
[ -n "$rows" ] || { echo "no rows in $table" >&2; exit 1; }

declare -A baseline
killed=0
survived=0
other=0

while IFS=$'\t' read -r id file line old new test_name status; do
  if [ "$wanted" != "  " ]; then
    case $wanted in *" $id "*) ;; *) continue ;; esac
  fi

  # the unchanged design must pass the named test first
  if [ -z "${baseline[$test_name]:-}" ]; then
    mirror "$out/base"
    if timeout -k 10 "$timeout_seconds" make -s -C "$out/base" "test-$test_name" >"$out/base-$test_name.log" 2>&1; then
      baseline[$test_name]=pass
    else
      baseline[$test_name]=fail
    fi
  fi

  work=$out/$id
  mirror "$work"
  if [ ! -f "$work/$file" ]; then
    mkdir -p "$(dirname "$work/$file")"
    cp "$file" "$work/$file"
  fi

  if [ "$(sed -n "${line}p" "$work/$file")" != "$old" ]; then
    result=stale
  elif [ "${baseline[$test_name]}" != pass ]; then
    result=baseline-fails
  else
    NEW=$new awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' "$work/$file" >"$work/mutant.v"
    mv "$work/mutant.v" "$work/$file"
    if ! slang --lint-only --ignore-unknown-modules -I "$work/rtl" "$work/$file" >"$work/build.log" 2>&1; then
      result=build-error
    else
      set +e
      timeout -k 10 "$timeout_seconds" make -s -C "$work" "test-$test_name" >"$work/test.log" 2>&1
      code=$?
      set -e
      if [ $code -eq 0 ]; then
        result=survived
      elif [ $code -eq 124 ] || [ $code -eq 137 ]; then
        result=timeout
      else
        result=killed
      fi
    fi
  fi

  case $result in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
  set_status "$id" "$result"
  echo "$id $result ($file:$line, $test_name)"
done <<<"$rows"

echo "$killed killed, $survived survived, $other not run to a verdict"
