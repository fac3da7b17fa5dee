#!/usr/bin/env bash
# Prove mutant M82 equivalent at the lane ports
# usage: M82.sh DIR [TASK]   (DIR holds the mutant's RTL copy in DIR/rtl)
# TASK is prove, the unbounded proof, or ports, a bounded search on the ports alone
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
mutant=$(cd "$1" && pwd)
task=${2:-prove}
work=$mutant/proof-M82-$task
rm -rf "$work"
mkdir -p "$work"

# Check that the fault lies in the modules the harness copies. The rest of the RTL, the lane
# unit and the top level that the harness stands in for included, must match.
modules=(gsl_ml_tx gsl_ml_policy gsl_ml_wake gsl_lane_tx)
for file in $(cd "$root" && find rtl -type f | sort); do
  [[ " ${modules[*]} " == *" $(basename "$file" .sv) "* ]] && continue
  if ! cmp -s "$root/$file" "$mutant/$file"; then
    echo "M82 $task: the mutant changes $file, which the harness takes from the RTL"
    exit 1
  fi
done

# Rename the mutant's modules, so both copies elaborate side by side
pattern="\\b($(IFS='|'; echo "${modules[*]}"))\\b"
for module in "${modules[@]}"; do
  sed -E "s/$pattern/\\1_mutant/g" "$mutant/rtl/$module.sv" > "$work/${module}_mutant.sv"
done

# Run the proof and keep its verdict
sed -e "s#GOLD#$root#g" -e "s#MUTANT#$work#g" "$root/dv/mutants/proof/M82.sby" > "$work/M82.sby"
echo "M82 $task: running"
start=$(date +%s)
sby -f -d "$work/sby" "$work/M82.sby" "$task" > "$work/sby.log" 2>&1 || true
grep -E 'summary|DONE' "$work/sby.log" || tail -n 20 "$work/sby.log"
echo "M82 $task: done in $(($(date +%s) - start)) s"
grep -q 'DONE (PASS' "$work/sby.log"
