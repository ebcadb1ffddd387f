#!/usr/bin/env bash
# Draw mutant lines from the unit RTL with shuf and append them to the table
#
# Usage: dv/mutants/draw_mutants.sh COUNT_CONTROL COUNT_DATAPATH [SEED] [SCOPE]
# Candidate lines are those where an operator of the fixed list applies. A line
# counts as control when it sits in a condition, a case item or a state,
# counter or enable assignment, and as datapath otherwise. Rows already in the
# table are never drawn again, and earlier rows are never rewritten. SCOPE
# limits the draw to line ranges, for example "rtl/lor_ted.sv:300-360 rtl/lor_afe_if.sv:150-230",
# so replacement rows can be drawn from the logic that took the place of gone lines.
set -euo pipefail
cd "$(dirname "$0")/../.."

control=$1
datapath=$2
seed=${3:-lorient}
scope=${4:-}
table=dv/mutants/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# The shared package, the top, the synchronizer wrapper and generated tables are not drawn
units=$(grep -v '^[+/-]' rtl/lor_full.f | grep -v -e lor_pkg -e lor_top -e lor_rst_sync)
units=$(for file in $units; do head -n 1 "$file" | grep -q '^// Generated' || echo "$file"; done)
python3 dv/mutants/candidates.py $units > "$work/all.tsv"
if [ -n "$scope" ]; then
  awk -F'\t' -v scope="$scope" '
    BEGIN { n = split(scope, parts, " ")
            for (i = 1; i <= n; i++) { split(parts[i], fr, ":"); split(fr[2], lr, "-")
                                       file[i] = fr[1]; first[i] = lr[1]; last[i] = lr[2] } }
    { for (i = 1; i <= n; i++) if ($2 == file[i] && $3 >= first[i] && $3 <= last[i]) { print; next } }
  ' "$work/all.tsv" > "$work/scoped.tsv"
  mv "$work/scoped.tsv" "$work/all.tsv"
fi

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs: each row is applied to a copy of rtl/ and run against its test\n' > "$table"
  printf 'id\tclass\tfile\tline\told\tnew\ttest\n' >> "$table"
fi
{ grep '^M' "$table" || true; } | cut -f3,4 > "$work/taken"
grep -v -F -f <(awk -F'\t' '{print $1"\t"$2"\t"}' "$work/taken") "$work/all.tsv" > "$work/free" || true

random_source() { yes "$seed"; }
# New ids continue after the highest one in the table
last=$({ grep -o '^M[0-9]*' "$table" || true; } | tr -d M | sort -n | tail -n 1)
next=$(( 10#${last:-0} + 1 ))
for class in control datapath; do
  count=$control
  [ "$class" = datapath ] && count=$datapath
  awk -F'\t' -v c="$class" '$1 == c' "$work/free" \
    | shuf -n "$count" --random-source=<(random_source) > "$work/$class"
  while IFS=$'\t' read -r cls file line old new test; do
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$cls" "$file" "$line" "$old" "$new" "$test" >> "$table"
    next=$(( next + 1 ))
  done < "$work/$class"
done
echo "table: $(grep -c '^M' "$table") rows in $table"
