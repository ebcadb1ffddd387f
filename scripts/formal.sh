#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/, each task on its own, and fail
# unless every task passes. FORMAL_JOBS caps the tasks that run at once (all
# of them by default).
set -euo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$repo/build/formal}")
jobs=${FORMAL_JOBS:-0}
mkdir -p "$out"

names=()
for sby_file in "$repo"/formal/*/*.sby; do
  base=$(basename "$sby_file" .sby)
  # A file without tasks runs once, under the name "-"
  tasks=$(sby --dumptasks "$sby_file")
  for task in ${tasks:--}; do
    [ "$task" != - ] || task=
    name=$base${task:+_$task}
    while [ "$jobs" -gt 0 ] && [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n || true
    done
    rm -rf "${out:?}/$name" "$out/$name.log"
    ( cd "$(dirname "$sby_file")" && sby -f -d "$out/$name" "$(basename "$sby_file")" $task > "$out/$name.log" 2>&1 ) &
    names+=("$name")
  done
done
[ ${#names[@]} -gt 0 ] || { echo "formal: no proofs found" >&2; exit 1; }
wait || true

# The status file holds PASS only when the engine decided the task
status=0
for name in "${names[@]}"; do
  if [ "$(cut -d ' ' -f 1 "$out/$name/status" 2>/dev/null)" = PASS ]; then
    echo "formal: $name PASS ($(grep -o 'summary: Elapsed clock time.*' "$out/$name.log" | head -n 1))"
  else
    echo "formal: $name did not pass, see $out/$name.log" >&2
    status=1
  fi
done
exit $status
