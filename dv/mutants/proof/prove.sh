#!/usr/bin/env bash
# Prove a mutant equivalent with its miter proof
# usage: prove.sh ID DIR [TASK...]   (DIR holds the mutant's RTL copy in DIR/rtl; the tasks
#        default to those of the row of proofs.tsv, and every task must pass)
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
id=$1
mutant=$(cd "$2" && pwd) || exit 1
shift 2
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/proof/proofs.tsv")
[[ -n "$row" ]] || { echo "$id proof: no row in proofs.tsv"; exit 1; }
read -ra modules <<< "$(cut -f2 <<< "$row")"
tasks=("$@")
[[ ${#tasks[@]} -gt 0 ]] || read -ra tasks <<< "$(cut -f3 <<< "$row")"
work=$mutant/proof-$id
rm -rf "$work"
mkdir -p "$work"

# Refuse a copy that changes RTL outside the modules the harness copies, because the harness
# takes the rest, the package included, from the unmutated RTL
for file in $(cd "$root" && find rtl -type f | sort); do
  [[ " ${modules[*]} " == *" $(basename "$file" .sv) "* ]] && continue
  if ! cmp -s "$root/$file" "$mutant/$file"; then
    echo "$id proof: the mutant changes $file, which the harness takes from the RTL"
    exit 1
  fi
done

# Rename the mutant's modules, so both copies elaborate side by side
pattern="\\b($(IFS='|'; echo "${modules[*]}"))\\b"
for module in "${modules[@]}"; do
  sed -E "s/$pattern/\\1_mutant/g" "$mutant/rtl/$module.sv" > "$work/${module}_mutant.sv"
done
sed -e "s#GOLD#$root#g" -e "s#MUTANT#$work#g" "$root/dv/mutants/proof/$id.sby" > "$work/$id.sby"

# Run each task, passing only when every one ends in PASS
status=0
for task in "${tasks[@]}"; do
  echo "$id proof: running $task"
  start=$(date +%s)
  sby -f -d "$work/$task" "$work/$id.sby" "$task" > "$work/$task.log" 2>&1
  grep -q 'DONE (PASS' "$work/$task.log" || status=1
  grep -E 'summary|DONE' "$work/$task.log" || tail -n 20 "$work/$task.log"
  echo "$id proof: $task done in $(($(date +%s) - start)) s"
done
exit $status
