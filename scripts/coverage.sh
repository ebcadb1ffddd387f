#!/usr/bin/env bash
# Line and branch coverage of rtl/ from the unit benches and reduced top-level tests
set -u

cd "$(dirname "$0")/.."
out=$(realpath -m "${1:-build/coverage}")
shift $(($# > 0 ? 1 : 0))
selection=("$@")
if [ ${#selection[@]} -eq 0 ]; then
    selection=(dv/unit dv/tests)
fi
python=${PYTHON:-python3}

# Coverage builds get their own build tree because the extra Verilator options
# would otherwise force a full rebuild of the plain test builds.
rm -rf "$out/data" "$out/report"
mkdir -p "$out/data" "$out/report"
export LOR_BUILD="$out/sim"
export LOR_COVERAGE_DATA="$out/data"
export LOR_COVERAGE_JOBS=2
export PYTHONPATH="$PWD/dv/coverage${PYTHONPATH:+:$PYTHONPATH}"

# Simulate
start=$(date +%s)
"$python" -m pytest -q -p no:cacheprovider -p coverage_hook -m "not slow" \
    "${selection[@]}" 2>&1 | tee "$out/pytest.log"
tests=${PIPESTATUS[0]}
wall=$(($(date +%s) - start))

# Merge and report
"$python" dv/coverage/report.py --data "$out/data" --out "$out/report" --wall "$wall" \
    | tee "$out/report/summary.txt"
report=${PIPESTATUS[0]}

if [ "$tests" -ne 0 ]; then
    echo "coverage: pytest exited with $tests, see $out/pytest.log"
fi
if [ "$tests" -ne 0 ] || [ "$report" -ne 0 ]; then
    exit 1
fi
