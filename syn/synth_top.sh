#!/usr/bin/env bash
# Synthesize the full-size design with the OpenROAD flow and report area per unit
set -euo pipefail
out=$(realpath -m "$1")
repo=$(cd "$(dirname "$0")/.." && pwd)
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
mkdir -p "$out"
cd "$out"

sources=""
for file in $(grep -v '^[+/-]' "$repo/rtl/lor_full.f"); do
  sources+=" $repo/$file"
done

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
  LOR_REPO="$repo" LOR_SOURCES="$sources" LOR_DEFINES="" \
  WORK_HOME="$out" NUM_CORES="$(nproc)" synth

report=$(find "$out/reports" -name 'synth_stat.txt' | head -n 1)
[ -s "$report" ] || { echo "synth: no synth_stat.txt" >&2; exit 1; }
python3 "$repo/syn/area_by_unit.py" "$report"
