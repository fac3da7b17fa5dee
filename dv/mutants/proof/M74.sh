#!/usr/bin/env bash
# Prove mutant M74 equivalent to the VC transmit bank
# usage: M74.sh MUTANT_DIR [WORK_DIR [TASK...]]   (MUTANT_DIR holds the mutated rtl/ copy,
#        the tasks of M74.sby default to prove and cover)
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
mutant=$(cd "$1" && pwd) || exit 1
work=${2:-$root/build/proof/M74}
shift $(( $# < 2 ? $# : 2 ))
tasks=("$@")
[[ ${#tasks[@]} -gt 0 ]] || tasks=(prove cover)
mkdir -p "$work" && work=$(cd "$work" && pwd) || exit 1
bank=gsl_vc_tx_bank.sv

# Refuse a copy that differs anywhere but the bank, because the miter shares the rest
echo "M74 proof: checking the mutant copy"
if ! diff -rq --exclude="$bank" "$root/rtl" "$mutant/rtl" > "$work/diff.txt"; then
  cat "$work/diff.txt"
  echo "M74 proof: the copy differs outside rtl/$bank, so the proof does not apply"
  exit 1
fi

# Rename the mutant module, so both copies elaborate side by side
sed 's/^module gsl_vc_tx_bank$/module gsl_vc_tx_bank_mutant/' "$mutant/rtl/$bank" \
  > "$work/gsl_vc_tx_bank_mutant.sv"
if [[ $(grep -c '^module gsl_vc_tx_bank_mutant$' "$work/gsl_vc_tx_bank_mutant.sv") -ne 1 ]]; then
  echo "M74 proof: no module line to rename in the copy"
  exit 1
fi
sed -e "s#ROOT#$root#g" -e "s#MUTANT#$work#g" "$root/dv/mutants/proof/M74.sby" > "$work/M74.sby"

# Run the unbounded proof, then the covers that show the fault's cases are reached
status=0
for task in "${tasks[@]}"; do
  echo "M74 proof: running $task"
  start=$(date +%s)
  sby -f -d "$work/$task" "$work/M74.sby" "$task" > "$work/$task.log" 2>&1 || status=1
  grep -E 'summary: (engine|successful|counterexample|  failed|  reached|  unreached)|DONE' "$work/$task.log" \
    | sed 's/^SBY [0-9:]* \[[^]]*\] //'
  echo "M74 proof: $task finished in $(( $(date +%s) - start )) s"
done
exit $status
