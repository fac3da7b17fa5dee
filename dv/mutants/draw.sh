#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the table
# usage: draw.sh UNIT TEST COUNT SEED FILE...
#        SINCE=REV draw.sh ...   (only lines added or changed since REV)
set -euo pipefail
unit=$1 test=$2 count=$3 seed=$4
shift 4
table="$(dirname "$0")/mutants.tsv"

# Fixed operator list, first match on a line wins
operators=(
  '==#!='
  '!=#=='
  '&&#||'
  '||#&&'
  ' + 1# - 1'
  ' - 1# + 1'
  '>=#>'
  ' < # <= '
  ' > # >= '
  "1'b1#1'b0"
  "1'b0#1'b1"
)

# List the lines of a file added or changed since SINCE
changed() {
  git diff -U0 "$SINCE" -- "$1" | awk '/^@@/ {
    split(substr($3, 2), range, ",")
    for (i = 0; i < (range[2] == "" ? 1 : range[2]); i++) printf " %d", range[1] + i
  }'
}

# List candidate lines as file:line:class, class control or data
candidates() {
  for f in "$@"; do
    local lines=""
    [[ -n "${SINCE:-}" ]] && lines="$(changed "$f") "
    awk -v f="$f" -v since="${SINCE:-}" -v lines="$lines" '
      /^[[:space:]]*\/\// { next }
      /`ifndef SYNTHESIS/ { skip = 1 }
      /`endif/ { skip = 0; next }
      skip { next }
      since != "" && index(lines, " " NR " ") == 0 { next }
      /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import)/ { next }
      /(==|!=|&&|\|\||\+ 1|- 1|>=| < | > |1.b[01])/ {
        class = ($0 ~ /(if \(|case|state|_nxt = [A-Z_]+;|valid|ready|req)/) ? "control" : "data"
        print f ":" NR ":" class
      }' "$f"
  done
}

rng() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }
half=$(( (count + 1) / 2 ))
{
  candidates "$@" | awk -F: '$3 == "control"' | shuf -n "$half" --random-source=<(rng)
  candidates "$@" | awk -F: '$3 == "data"' | shuf -n "$(( count - half ))" --random-source=<(rng)
} | while IFS=: read -r file line class; do
  text=$(sed -n "${line}p" "$file")
  for op in "${operators[@]}"; do
    old=${op%%#*}
    new=${op#*#}
    if [[ "$text" == *"$old"* ]]; then
      mutated=${text/"$old"/"$new"}
      # Number after the highest id, since rows whose lines are gone leave gaps
      id=$(( $(cut -f1 "$table" | sed -n 's/^M0*//p' | sort -n | tail -n 1) + 1 ))
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$line" \
        "$(echo "$text" | sed 's/^[[:space:]]*//')" "$(echo "$mutated" | sed 's/^[[:space:]]*//')" \
        "$test" >> "$table"
      break
    fi
  done
done
