#!/usr/bin/env bash
# Apply each mutant to a copy of the RTL and run its test
# usage: run.sh [ID...]   (all rows when no ID is given)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
out=build/mutants
mkdir -p "$out"
: > "$out/results.tsv"
jobs=${JOBS:-2}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir="$out/$id"
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # Apply the fault, finding the line again if it moved
  local text; text=$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//')
  if [[ "$text" != "$old" ]]; then
    local hits; hits=$(grep -nF -- "$old" "$dir/$file" | cut -d: -f1)
    if [[ $(echo "$hits" | grep -c .) -ne 1 ]]; then
      printf '%s\tline-gone\n' "$id" >> "$out/results.tsv"; return
    fi
    line=$hits
  fi
  local indent; indent=$(sed -n "${line}p" "$dir/$file" | sed 's/[^[:space:]].*//')
  awk -v n="$line" -v t="$indent$new" 'NR == n { print t; next } { print }' "$dir/$file" > "$dir/tmp" \
    && mv "$dir/tmp" "$dir/$file"

  # Build and run the unit test on the copy, unoptimized because GCC takes minutes on the
  # largest testbench classes at -O1
  sed "s#^rtl/#$dir/rtl/#" "dv/unit/$test/files.f" > "$dir/files.f"
  if ! verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -j 1 -CFLAGS -O0 \
      -I"$dir/rtl" -f "$dir/files.f" "dv/unit/$test/tb_$test.sv" --top-module "tb_$test" \
      -Mdir "$dir/obj" > "$dir/build.log" 2>&1; then
    printf '%s\tno-build\n' "$id" >> "$out/results.tsv"; return
  fi
  "$dir/obj/Vtb_$test" +verilator+rand+reset+2 +verilator+seed+"$(awk -v u="$test" '$1 == u { print $2 }' dv/tests/cases/unit_seeds.txt | grep . || echo 1)" \
    > "$dir/run.log" 2>&1
  if grep -q '^PASS' "$dir/run.log" && ! grep -qi 'assert\|fatal\|FAIL' "$dir/run.log"; then
    # Prove a survivor equivalent where an eqy script is given for it
    if [[ -f "dv/mutants/eqy/$id.eqy" ]]; then
      sed "s#MUTANT#$dir#g" "dv/mutants/eqy/$id.eqy" > "$dir/$id.eqy"
      if eqy -f -d "$dir/eqy" "$dir/$id.eqy" > "$dir/eqy.log" 2>&1 && grep -q 'DONE (PASS' "$dir/eqy.log"; then
        printf '%s\tequivalent\n' "$id" >> "$out/results.tsv"; return
      fi
    fi
    printf '%s\tsurvived\n' "$id" >> "$out/results.tsv"
  else
    printf '%s\tkilled\n' "$id" >> "$out/results.tsv"
  fi
}

ids=" $* "
while IFS=$'\t' read -r id unit class file line old new test; do
  [[ "$id" == M* ]] || continue
  [[ "$ids" == "  " || "$ids" == *" $id "* ]] || continue
  echo "mutant $id ($unit, $file:$line): running"
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
done < "$table"
wait

# Summarize, failing on an unwaived survivor and on a row that no longer applies
sort -o "$out/results.tsv" "$out/results.tsv"
status=0
while IFS=$'\t' read -r id result; do
  echo "mutant $id: $result"
  if [[ "$result" == survived ]] && ! grep -q "^$id"$'\t' "$waivers" 2>/dev/null; then status=1; fi
  if [[ "$result" == no-build || "$result" == line-gone ]]; then
    echo "mutant $id: takes its row out of the table, it is no test of the design"
    status=1
  fi
done < "$out/results.tsv"
[[ -s "$out/results.tsv" ]] || { echo "mutants: no results"; exit 1; }
exit $status
