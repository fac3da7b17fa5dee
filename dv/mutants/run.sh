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
limit=${MUTANT_TIMEOUT:-1200}

# Give a run's verdict from its log alone. Only the test's own verdict lines count, the
# optional [time] prefix being Verilator's, so no summary text can decide it.
verdict() {
  if grep -qE '^(\[[^]]*\] )?(FAIL|%Error|%Fatal)\b' "$1"; then echo killed
  elif grep -qE '^PASS\b' "$1"; then echo survived
  else echo no-verdict; fi
}

# Build a unit test on the RTL copy in a folder and run it on its seed
run_test() {
  local dir=$1 test=$2 seed
  seed=$(awk -v u="$test" '$1 == u { print $2 }' dv/tests/cases/unit_seeds.txt | grep . || echo 1)

  # Build unoptimized, because GCC takes minutes on the largest testbench classes at -O1
  sed "s#^rtl/#$dir/rtl/#" "dv/unit/$test/files.f" > "$dir/files.f"
  verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -j 1 -CFLAGS -O0 \
    -I"$dir/rtl" -f "$dir/files.f" "dv/unit/$test/tb_$test.sv" --top-module "tb_$test" \
    -Mdir "$dir/obj" > "$dir/build.log" 2>&1 || {
    tail -n 5 "$dir/build.log" | sed "s#^#$dir: #" >&2
    echo no-build
    return
  }
  timeout "$limit" "$dir/obj/Vtb_$test" +verilator+rand+reset+2 +verilator+seed+"$seed" > "$dir/run.log" 2>&1
  local status=$?

  # Drop the build once it has run, because the whole table's builds take about 20 GB
  rm -rf "$dir/obj"
  [[ $status -eq 124 ]] && { echo time-out; return; }
  verdict "$dir/run.log"
}

# Run a test on the unmutated RTL; it must survive, or no kill means anything
baseline() {
  local dir="$out/base-$1"
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  printf 'base-%s\t%s\n' "$1" "$(run_test "$dir" "$1")" >> "$out/results.tsv"
}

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

  local result; result=$(run_test "$dir" "$test")

  # Prove a survivor equivalent from reset where a miter proof is given for it
  if [[ "$result" == survived ]] && cut -f1 dv/mutants/proof/proofs.tsv | grep -qx "$id"; then
    if dv/mutants/proof/prove.sh "$id" "$dir" > "$dir/proof.log" 2>&1; then
      result=equivalent
    fi
    find "$dir/proof-$id" -mindepth 1 -maxdepth 1 -type d -exec rm -rf {} +
  fi

  # Prove a survivor equivalent where an eqy script is given for it
  if [[ "$result" == survived && -f "dv/mutants/eqy/$id.eqy" ]]; then
    sed "s#MUTANT#$dir#g" "dv/mutants/eqy/$id.eqy" > "$dir/$id.eqy"
    if eqy -f -d "$dir/eqy" "$dir/$id.eqy" > "$dir/eqy.log" 2>&1 && grep -q 'DONE (PASS' "$dir/eqy.log"; then
      result=equivalent
    fi
    rm -rf "$dir/eqy"
  fi
  printf '%s\t%s\n' "$id" "$result" >> "$out/results.tsv"
}

# Pick the rows to run
rows=$(awk -F'\t' -v ids="$*" 'BEGIN { n = split(ids, list, " "); for (i in list) want[list[i]] = 1 }
  $1 ~ /^M/ && (n == 0 || $1 in want)' "$table")
[[ -n "$rows" ]] || { echo "mutants: no rows to run"; exit 1; }

# Run each of their tests on the unmutated RTL first
for test in $(cut -f8 <<< "$rows" | sort -u); do
  echo "baseline $test: running"
  baseline "$test" < /dev/null &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
done
wait
status=0
while IFS=$'\t' read -r id result; do
  echo "$id: $result"
  [[ "$result" == survived ]] || status=1
done < "$out/results.tsv"
[[ $status -eq 0 ]] || { echo "mutants: a test does not pass on the unmutated RTL, so no mutant is run"; exit 1; }
: > "$out/results.tsv"

# Run the mutants
while IFS=$'\t' read -r id unit class file line old new test; do
  echo "mutant $id ($unit, $file:$line): running"
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" < /dev/null &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
done <<< "$rows"
wait

# Summarize, failing on an unwaived survivor and on any run without a verdict of its own
sort -o "$out/results.tsv" "$out/results.tsv"
while IFS=$'\t' read -r id result; do
  echo "mutant $id: $result"
  case $result in
    killed | equivalent) ;;
    survived) grep -q "^$id"$'\t' "$waivers" 2>/dev/null || status=1 ;;
    no-build | line-gone)
      echo "mutant $id: takes its row out of the table, it is no test of the design"
      status=1 ;;
    *)
      echo "mutant $id: no verdict from its test ($result), which is no kill"
      status=1 ;;
  esac
done < "$out/results.tsv"
[[ -s "$out/results.tsv" ]] || { echo "mutants: no results"; exit 1; }
if [[ $(grep -c . "$out/results.tsv") -ne $(grep -c . <<< "$rows") ]]; then
  echo "mutants: $(grep -c . "$out/results.tsv") results for $(grep -c . <<< "$rows") rows"
  status=1
fi

# Count the verdicts, telling waived survivors from the others
awk -F'\t' -v waivers="$waivers" '
  BEGIN { while ((getline line < waivers) > 0) { split(line, f, "\t"); waived[f[1]] = 1 } }
  { rows++; if ($2 == "survived") count[$1 in waived ? "survived, waived" : "survived, not waived"]++
    else count[$2]++ }
  END {
    printf "mutants: %d rows", rows
    split("killed|equivalent|survived, waived|survived, not waived|no-build|line-gone|time-out|no-verdict", names, "|")
    for (i = 1; i <= 8; i++) if (names[i] in count) printf ", %d %s", count[names[i]], names[i]
    printf "\n"
  }' "$out/results.tsv"
exit $status
