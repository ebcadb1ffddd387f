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
# net that is not buffered before placement, so the recovery and removal
# paths from them are reported on their own, ahead of the data paths.
cat >"$out/sta.tcl" <<TCL
$(for lib in "${libs[@]}"; do echo "read_liberty $lib"; done)
read_verilog $netlist
link_design lor_top
read_sdc $repo/syn/constraint.sdc
set sta_recovery_removal_checks_enabled 1
check_setup -verbose

# The false path of rst_n holds only while it reaches the synchronizers alone
set rst_loads [get_pins -of_objects [get_nets rst_n] -filter "direction == input"]
if {[llength \$rst_loads] == 0} { error "rst_n drives no pin" }
foreach pin \$rst_loads {
  if {![string match {u_*_rst_sync*} [get_full_name \$pin]]} {
    error "rst_n reaches [get_full_name \$pin] outside the reset synchronizers"
  }
}
puts "rst_n drives [llength \$rst_loads] pins, all in the reset synchronizers"

puts "== reset release =="
set reset_pins [all_registers -async_pins]
report_checks -path_delay max -to \$reset_pins -group_path_count 3 -format full -fields {fanout} -digits 1
report_checks -path_delay min -to \$reset_pins -group_path_count 3 -format full -fields {fanout} -digits 1
foreach {check delay} {recovery max removal min} {
  set path [lindex [find_timing_paths -path_delay \$delay -to \$reset_pins] 0]
  if {\$path eq ""} { error "no \$check path" }
  puts "worst \$check slack [sta::format_time [\$path slack] 1] at [get_full_name [\$path pin]]"
}
set resets [open $out/reset_slack.txt w]
foreach pin \$reset_pins {
  puts \$resets "[get_full_name \$pin] [get_property \$pin slack_max] [get_property \$pin slack_min]"
}
close \$resets

puts "== data paths =="
report_checks -path_delay max -path_group core_clock -group_path_count 20 -format full -fields {fanout} -digits 1
# A flop's reset pins are among its data pins, so they are left out here
foreach pin \$reset_pins { set is_reset([get_full_name \$pin]) 1 }
set worst ""
set tns 0.0
set endpoints [open $out/endpoint_slack.txt w]
foreach pin [concat [all_registers -edge_triggered -data_pins] [all_outputs]] {
  if {[info exists is_reset([get_full_name \$pin])]} { continue }
  set slack [get_property \$pin slack_max]
  puts \$endpoints "[get_full_name \$pin] \$slack"
  if {![string is double -strict \$slack]} { continue }
  if {\$worst eq "" || \$slack < \$worst} { set worst \$slack }
  if {\$slack < 0} { set tns [expr {\$tns + \$slack}] }
}
close \$endpoints
if {\$worst eq ""} { error "no timed setup endpoint" }
puts "worst slack max [format %.1f \$worst]"
puts "tns max [format %.1f \$tns]"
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
echo "setup, recovery and removal timing per unit at the slow corner, period from syn/constraint.sdc ($out/sta.rpt)"
python3 "$repo/syn/slack_by_unit.py" "$out/sta.rpt" "$out/endpoint_slack.txt" "$out/reset_slack.txt" || status=1
exit $status
