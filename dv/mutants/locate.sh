# sourced by run.sh

# prints the number of the line of FILE that reads exactly TEXT, taking the
# match nearest to HINT; prints the reason and returns 1 when no line or two
# equally near lines match
locate_line() {
  local file=$1 hint=$2 text=$3
  [ -f "$file" ] || { echo "no file $file"; return 1; }
  TEXT=$text awk -v hint="$hint" '
    $0 == ENVIRON["TEXT"] {
      distance = NR - hint
      if (distance < 0) distance = -distance
      if (best == "" || distance < nearest) {
        best = NR
        nearest = distance
        tied = ""
      } else if (distance == nearest) {
        tied = NR
      }
    }
    END {
      if (best == "") { print "old text not found"; exit 1 }
      if (tied != "") { print "old text ambiguous, lines " best " and " tied " are equally near " hint; exit 1 }
      print best
    }' "$file"
}
