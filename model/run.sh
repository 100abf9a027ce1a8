#!/usr/bin/env bash
# Check the ordering models
set -euo pipefail

out=${1:-build/model-check}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

# Generate, build and run each verifier
for model in "$here"/*.m; do
  name=$(basename "$model" .m)
  echo "model: $name"
  rumur --deadlock-detection stuck "$model" --output "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if ! timeout 300 "$out/$name" > "$out/$name.log" 2>&1; then
    tail -40 "$out/$name.log"
    echo "model: $name FAIL"
    exit 1
  fi
  grep -E "states,|No error found" "$out/$name.log"
done
echo "model: PASS"
