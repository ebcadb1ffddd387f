# Setup and hold slack, power and area of the routed block at each corner
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(RESULTS)/6_final.odb
read_sdc $::env(RESULTS)/6_final.sdc

# Without a SPEF from extraction the routed estimate stands in
if {[file exists $::env(RESULTS)/6_final.spef]} {
  read_spef $::env(RESULTS)/6_final.spef
  puts "parasitics extracted"
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
  estimate_parasitics -global_routing
  puts "parasitics estimated"
}
set_propagated_clock [all_clocks]

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner] 0]
    if {$path eq ""} {
      error "no $check path at corner $corner"
    }
    puts "slack $corner $check [sta::format_time [$path slack] 2] ps"
  }
  puts "== power $corner =="
  report_power -scene $corner
}
report_design_area

# Signal nets with two or more pins and no routed wire
set checked 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr checked
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "nets checked $checked, unrouted $unrouted"
