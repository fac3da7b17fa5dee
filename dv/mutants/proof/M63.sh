#!/usr/bin/env bash
# Prove mutant M63 equivalent at the link control ports
# usage: M63.sh DIR [TASK]   (DIR holds the mutant's RTL copy in DIR/rtl)
# TASK is prove, the unbounded proof, pdr, a second unbounded proof on the ports alone, or ports, a
# bounded search on the ports alone
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
mutant=$(cd "$1" && pwd)
task=${2:-prove}
work=$mutant/proof-M63-$task
rm -rf "$work"
mkdir -p "$work"

# Check that the fault lies in the link control, because the harness takes the rest of the RTL,
# the package included, from the unmutated copy
modules=(gsl_link_ctrl)
for file in $(cd "$root" && find rtl -type f | sort); do
  [[ " ${modules[*]} " == *" $(basename "$file" .sv) "* ]] && continue
  if ! cmp -s "$root/$file" "$mutant/$file"; then
    echo "M63 $task: the mutant changes $file, which the harness takes from the RTL"
    exit 1
  fi
done

# Rename the mutant's module, so both copies elaborate side by side
pattern="\\b($(IFS='|'; echo "${modules[*]}"))\\b"
for module in "${modules[@]}"; do
  sed -E "s/$pattern/\\1_mutant/g" "$mutant/rtl/$module.sv" > "$work/${module}_mutant.sv"
done

# Run the proof and keep its verdict
sed -e "s#GOLD#$root#g" -e "s#MUTANT#$work#g" "$root/dv/mutants/proof/M63.sby" > "$work/M63.sby"
echo "M63 $task: running"
start=$(date +%s)
sby -f -d "$work/sby" "$work/M63.sby" "$task" > "$work/sby.log" 2>&1 || true
grep -E 'summary|DONE' "$work/sby.log" || tail -n 20 "$work/sby.log"
echo "M63 $task: done in $(($(date +%s) - start)) s"
grep -q 'DONE (PASS' "$work/sby.log"
