#!/usr/bin/env bash
# one line per property from the sby work folders, non-zero unless every one passed as stated
# jobs named in FORMAL_KNOWN are listed known issues: their verdict is printed and does not fail
set -u
out=$1
known=" ${FORMAL_KNOWN:-} "
status=0

result() {
  local job=$2 log="$out/$2/logfile.txt" mode depth
  if [ ! -f "$log" ]; then echo "missing"; return; fi
  mode=$(sed -n 's/^mode *//p' "dv/formal/$job.sby" | head -1)
  depth=$(sed -n 's/^depth *//p' "dv/formal/$job.sby" | head -1)
  if grep -q 'DONE (PASS' "$log"; then
    if [ "$mode" = bmc ]; then echo "bounded to depth $depth"; else echo "proved"; fi
  elif grep -q 'DONE (FAIL' "$log"; then
    echo "failed ($(grep -o 'failed assertion [^ ]*' "$log" | head -1 | sed 's/.*\.//'))"
  else
    echo "undecided ($(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | cut -c7-))"
  fi
}

line() {
  local number=$1 text=$2 jobs=$3 job verdict all=""
  for job in $jobs; do
    verdict=$(result "$out" "$job")
    case $verdict in
      proved | bounded*) ;;
      *)
        case $known in
          *" $job "*) verdict="$verdict, known issue" ;;
          *) status=1 ;;
        esac
        ;;
    esac
    all="$all${all:+; }$job $verdict"
  done
  printf '%s  %-58s %s\n' "$number" "$text" "$all"
}

line 1 "each line is resident at most once" tag
line 2 "a way holds one superblock and one class within 64 B" tag
line 3 "a dirty line leaves through exactly one write-back" "wb wb_bound"
line 4 "no two MSHRs own one line" mshr
line 5 "every request answered once, in order per ID, in bound" "port port_bound"
exit $status
