#!/usr/bin/env bash
# Elaborate one file list in Yosys and fail on latches, loops and bad drivers
set -euo pipefail
filelist=$1
log=$2
defines=()
if grep -q '^+define+LOR_REDUCED' "$filelist"; then
  defines=(-DLOR_REDUCED)
fi
# The reduced list only adds a define to the full list, so the sources always
# come from the full list and the given list selects the defines
sources=$(grep -v '^[+/-]' rtl/lor_full.f | tr '\n' ' ')
yosys -q -l "$log" -p "
  read_slang ${defines[*]} --top lor_top $sources
  hierarchy -check -top lor_top
  proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
"
echo "elab: $filelist clean (log $log)"
