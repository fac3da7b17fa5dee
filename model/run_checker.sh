#!/bin/sh
# Run one rumur checker and judge its log
checker="$1"
log="$2"
name=$(basename "$checker")

# Run with a time limit
start=$(date +%s)
timeout 300 "$checker" > "$log" 2>&1
status=$?
elapsed=$(( $(date +%s) - start ))
tail -n 4 "$log" | sed -n '/states/p'

# Judge the result
if [ "$status" -eq 124 ]; then
  echo "FAIL: $name timed out after 300 s"
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q "No error found" "$log"; then
  sed -n '/error trace for/,+2p;/not hit/p;/violated/p' "$log" | head -n 20
  echo "FAIL: $name (see $log)"
  exit 1
fi
echo "PASS: $name in ${elapsed} s"
