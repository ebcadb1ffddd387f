#!/usr/bin/env bash
# Synthesize one unit at full size for ASAP7 (slow corner) and time it at 600 MHz.
# Usage: syn/unit_synth.sh [unit] [build dir], for example syn/unit_synth.sh lor_ec
# SYN_DEFINES passes extra read_slang options, for example -DLOR_REDUCED for a
# quick trial or -GHeadSlots=0 for a tail lane.
set -euo pipefail

unit=${1:-lor_ec}
repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${2:-$repo/build/syn_$unit}" && cd "${2:-$repo/build/syn_$unit}" && pwd)
lib_dir=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}/platforms/asap7/lib/NLDM
period_ps=1667

# Slow-corner RVT libraries, unpacked because both tools read plain liberty
mkdir -p "$out/lib"
libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  src=$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)
  dst=$out/lib/$(basename "${src%.gz}")
  if [[ $src == *.gz ]]; then gunzip -c "$src" >"$dst"; else cp "$src" "$dst"; fi
  libs+=("$dst")
done
seq_lib=${libs[4]}
lib_args=$(printf -- '-liberty %s ' "${libs[@]}")
# ABC maps for delay and then buffers and sizes, because nothing later in this
# script repairs fanout. It sees no register clock-to-output or setup time, so
# its target is shorter than the period.
abc_target_ps=1250
abc_script="strash;&get,-n;&fraig,-x;&put;scorr;dc2;strash;&get,-n;&dch,-f;&nf,-D,$abc_target_ps;&put"
abc_script+=";buffer,-N,16;upsize,-D,$abc_target_ps;dnsize,-D,$abc_target_ps;stime,-p"
dont_use='-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*'
# ABC takes every input port and register output as driven by a BUFx2, as in
# the OpenROAD flow. Without it the fan-out of a register is never buffered.
cat >"$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
CONSTR

# Every design file is read and --top picks the unit, so submodules of any
# unit are found without a list per unit
sources=($(cd "$repo" && grep -v '^[+/-]' rtl/lor_full.f))

cat >"$out/synth.ys" <<YS
read_slang ${SYN_DEFINES:-} --top $unit $(for s in "${sources[@]}"; do printf '%s ' "$repo/$s"; done)
hierarchy -top $unit
synth -top $unit -flatten
dfflibmap -liberty $seq_lib $dont_use
abc $lib_args $dont_use -constr $out/abc.constr -script +$abc_script
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
splitnets -ports
opt_clean -purge
tee -o $out/area.rpt stat -top $unit $lib_args
write_verilog -noattr -noexpr $out/$unit.v
YS
yosys -q -l "$out/synth.log" "$out/synth.ys"

# Static timing of the data paths. The reset net is unbuffered before
# placement, so it is not timed here.
cat >"$out/sta.tcl" <<TCL
$(for l in "${libs[@]}"; do echo "read_liberty $l"; done)
read_verilog $out/$unit.v
link_design $unit
create_clock -name clk -period $period_ps [get_ports clk_i]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
report_checks -path_delay max -group_path_count 5 -format full -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
TCL
sta -no_init -exit "$out/sta.tcl" >"$out/sta.rpt" 2>&1

echo "unit $unit at ${period_ps} ps, slow corner"
grep -E "Chip area|sequential" "$out/area.rpt"
grep -E "^worst slack|^tns" "$out/sta.rpt"
