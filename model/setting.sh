#!/bin/sh
# Write one setting of a Murphi model
set -e
source="$1"
target="$2"
shift 2
cp "$source" "$target.tmp"

# Apply each NAME=VALUE to a constant, and drop=TEXT to the lines that end in "-- TEXT"
for setting in "$@"; do
  name="${setting%%=*}"
  value="${setting#*=}"
  if [ "$name" = drop ]; then
    count=$(grep -c -- "-- $value\$" "$target.tmp" || true)
    if [ "$count" -eq 0 ]; then
      echo "FAIL: no line of $source ends in \"-- $value\""
      exit 1
    fi
    sed -i "/-- $value\$/d" "$target.tmp"
    echo "setting: $count lines marked \"$value\" left out"
  else
    if ! grep -q "^  $name: [0-9]*;" "$target.tmp"; then
      echo "FAIL: $source declares no constant $name"
      exit 1
    fi
    sed -i "s/^  $name: [0-9]*;/  $name: $value;/" "$target.tmp"
  fi
done

mv "$target.tmp" "$target"
echo "setting: wrote $target"
