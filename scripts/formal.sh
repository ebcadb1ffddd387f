#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/ and fail unless each one passes
set -euo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$repo/build/formal}")
mkdir -p "$out"

pids=()
names=()
for sby_file in "$repo"/formal/*/*.sby; do
  name=$(basename "$sby_file" .sby)
  ( cd "$(dirname "$sby_file")" && sby -f -d "$out/$name" "$(basename "$sby_file")" > "$out/$name.log" 2>&1 ) &
  pids+=($!)
  names+=("$name")
done
[ ${#pids[@]} -gt 0 ] || { echo "formal: no proofs found" >&2; exit 1; }

status=0
for i in "${!pids[@]}"; do
  if wait "${pids[$i]}" && grep -q "DONE (PASS" "$out/${names[$i]}.log"; then
    echo "formal: ${names[$i]} PASS ($(grep -o 'summary: Elapsed clock time.*' "$out/${names[$i]}.log" | head -n 1))"
  else
    echo "formal: ${names[$i]} did not pass, see $out/${names[$i]}.log" >&2
    status=1
  fi
done
exit $status
