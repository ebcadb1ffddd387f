# Setup, hold, recovery and removal slack, power and area of the routed block at each corner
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

# Worst path of every path group, sorted by its check. Output checks count as
# setup and hold, and recovery and removal are those of the reset pins.
foreach corner {WC BC} {
  foreach delay {max min} {
    foreach path [find_timing_paths -path_delay $delay -group_path_count 1 -scenes $corner] {
      set role [$path check_role]
      switch -glob -- $role {
        recovery { set check recovery }
        removal { set check removal }
        *setup { set check setup }
        *hold { set check hold }
        default { error "unknown check $role at corner $corner" }
      }
      set slack [$path slack]
      if {![info exists worst($check)] || $slack < [lindex $worst($check) 0]} {
        set worst($check) [list $slack [get_full_name [$path pin]]]
      }
    }
  }
  foreach check {setup hold recovery removal} {
    if {![info exists worst($check)]} {
      error "no $check path at corner $corner"
    }
    lassign $worst($check) slack pin
    puts "slack $corner $check [sta::format_time $slack 2] ps at $pin"
  }
  array unset worst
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
