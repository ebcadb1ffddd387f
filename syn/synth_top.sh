#!/usr/bin/env bash
# Whole-design synthesis on ASAP7 with area per unit and slow-corner setup timing
set -euo pipefail
out=$(realpath -m "$1")
repo=$(cd "$(dirname "$0")/.." && pwd)
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
command -v sta >/dev/null || { echo "synth: OpenSTA (sta) is missing" >&2; exit 1; }
mkdir -p "$out"
cd "$out"

sources=""
for file in $(grep -v '^[+/-]' "$repo/rtl/lor_full.f"); do
  sources+=" $repo/$file"
done

# Synthesis
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
  LOR_REPO="$repo" LOR_SOURCES="$sources" LOR_DEFINES="" \
  WORK_HOME="$out" NUM_CORES="${NUM_CORES:-2}" synth

stat_report=$(find "$out/reports" -name 'synth_stat.txt' | head -n 1)
netlist=$(find "$out/results" -name '1_2_yosys.v' | head -n 1)
[ -s "$stat_report" ] || { echo "synth: no synth_stat.txt" >&2; exit 1; }
[ -s "$netlist" ] || { echo "synth: no 1_2_yosys.v netlist" >&2; exit 1; }

# Slow-corner RVT libraries, the same set as syn/unit_synth.sh
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"
libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  src=$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)
  dst=$out/lib/$(basename "${src%.gz}")
  if [[ $src == *.gz ]]; then gunzip -c "$src" >"$dst"; else cp "$src" "$dst"; fi
  libs+=("$dst")
done

# Static timing. The reset synchronizers drive every reset pin through one
# net that is not buffered before placement, so recovery checks are off and
# the few data paths that start at a synchronizer are reported on their own
# and left out of the figures below them.
cat >"$out/sta.tcl" <<TCL
$(for lib in "${libs[@]}"; do echo "read_liberty $lib"; done)
read_verilog $netlist
link_design lor_top
read_sdc $repo/syn/constraint.sdc
set sta_recovery_removal_checks_enabled 0
check_setup -verbose
set reset_sources [get_cells {u_*_rst_sync.rst_no*}]
if {[llength \$reset_sources] == 0} { error "no reset synchronizer output found" }
puts "== paths from the reset synchronizers =="
report_checks -path_delay max -from \$reset_sources -group_path_count 3 -format full -fields {fanout} -digits 1
set_false_path -from \$reset_sources
puts "== data paths =="
report_checks -path_delay max -group_path_count 20 -format full -fields {fanout} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
set endpoints [open $out/endpoint_slack.txt w]
foreach pin [concat [all_registers -edge_triggered -data_pins] [all_outputs]] {
  puts \$endpoints "[get_full_name \$pin] [get_property \$pin slack_max]"
}
close \$endpoints
TCL
sta -no_init -exit "$out/sta.tcl" >"$out/sta.rpt" 2>&1 || {
  echo "synth: OpenSTA failed, see $out/sta.rpt" >&2
  exit 1
}

# Reports
status=0
echo "area per unit ($stat_report)"
python3 "$repo/syn/area_by_unit.py" "$stat_report" || status=1
echo
echo "setup timing per unit at the slow corner, period from syn/constraint.sdc ($out/sta.rpt)"
python3 "$repo/syn/slack_by_unit.py" "$out/sta.rpt" "$out/endpoint_slack.txt" || status=1
exit $status
