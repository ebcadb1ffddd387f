#!/usr/bin/env bash
# Line and branch coverage of rtl/ from the unit benches and reduced top-level tests
set -u -f

cd "$(dirname "$0")/.."
out=$(realpath -m "${1:-build/coverage}")
shift $(($# > 0 ? 1 : 0))

# Each further argument is a group of pytest arguments with its own process
# and build folder, optionally named with a prefix, for example
# 'top-b:dv/tests -k "not random_closed_loop"'
groups=("$@")
if [ ${#groups[@]} -eq 0 ]; then
    groups=(dv/unit dv/tests)
fi
python=${PYTHON:-python3}
command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage is missing" >&2; exit 1; }

# Coverage builds get their own build tree because the extra Verilator options
# would otherwise force a full rebuild of the plain test builds.
rm -rf "$out/data" "$out/report" "$out/logs"
mkdir -p "$out/data" "$out/report" "$out/logs"
export LOR_COVERAGE_DATA="$out/data"
export LOR_BUILD_JOBS=${LOR_BUILD_JOBS:-2}
export PYTHONPATH="$PWD/dv/coverage${PYTHONPATH:+:$PYTHONPATH}"

# Simulate
start=$(date +%s)
names=()
pids=()
for index in "${!groups[@]}"; do
    group=${groups[$index]}
    name=group$index
    if [[ $group =~ ^([A-Za-z0-9_-]+):(.*)$ ]]; then
        name=${BASH_REMATCH[1]}
        group=${BASH_REMATCH[2]}
    fi
    names+=("$name")
    eval "arguments=($group)"
    LOR_BUILD="$out/sim/$name" LOR_COVERAGE_GROUP="$name" \
        "$python" -m pytest -q -p no:cacheprovider -p coverage_hook -m "not slow" "${arguments[@]}" \
        > "$out/logs/$name.log" 2>&1 &
    pids+=($!)
done
tests=0
for index in "${!groups[@]}"; do
    status=0
    wait "${pids[$index]}" || status=$?
    cat "$out/logs/${names[$index]}.log"
    echo "coverage: group ${names[$index]} ended with pytest status $status after $(($(date +%s) - start)) s"
    [ "$status" -eq 0 ] || tests=$status
done
wall=$(($(date +%s) - start))

# Merge and report
"$python" dv/coverage/report.py --data "$out/data" --out "$out/report" --wall "$wall" \
    --root "${LOR_SRC_ROOT:-$PWD}" | tee "$out/report/summary.txt"
report=${PIPESTATUS[0]}

if [ "$tests" -ne 0 ]; then
    echo "coverage: a test group failed, see $out/logs"
fi
if [ "$tests" -ne 0 ] || [ "$report" -ne 0 ]; then
    exit 1
fi
