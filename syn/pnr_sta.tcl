# Sign-off figures of a routed unit (make pnr, through the flow's "run" target so that the
# flow's libraries and corners apply): the final database with the parasitics the flow
# extracted after detailed routing, propagated clocks, every corner of CORNERS. Writes
# machine-readable lines (AMP_...) to $AMP_STA_OUT for syn/pnr_report.py and the worst paths of
# each corner next to it. Setup and hold cover every path group (register data pins, macro
# pins, output ports, the recovery and removal checks of the resets, the crossing exceptions).
# A missing input (database, parasitics) stops the script with an error.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out [open $::env(AMP_STA_OUT) w]
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "pnr_sta: no parasitics $spef (the flow's extraction did not run)"
}
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $spef
}
set_propagated_clock [all_clocks]

puts $out "AMP_DESIGN $::env(DESIGN_NAME)"
puts $out "AMP_CORNERS $::env(CORNERS)"
foreach c [all_clocks] {
  puts $out [format "AMP_CLOCK %s %.1f" [get_name $c] [get_property $c period]]
}

# Cells: instances other than the physical-only ones (fill, tap, decap), macros apart.
set block [ord::get_db_block]
set physical {}
foreach name [find_physical_only_masters] {
  dict set physical $name 1
}
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [dict exists $physical [$master getName]] } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
}
puts $out "AMP_CELLS $cells $macros"
sta::redirect_string_begin
report_design_area
set area [string trim [sta::redirect_string_end]]
puts $out "AMP_AREA $area"

# Unrouted nets: a signal net with two or more pins and no routed wire.
set unrouted {}
foreach net [$block getNets] {
  if { [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}
puts $out "AMP_UNROUTED [llength $unrouted]"
foreach n [lrange $unrouted 0 19] {
  puts $out "AMP_UNROUTED_NET $n"
}

# Ports without a delay (every port has one in the SDC): a port whose worst path, searched with
# unconstrained paths included, is unconstrained. A port on no path at all (an input that drives
# nothing after synthesis, such as the queue error bits above the configuration's queues) is
# counted apart.
proc port_path { port dir } {
  set paths [find_timing_paths -path_delay max -unconstrained $dir $port]
  if { [llength $paths] == 0 } {
    return none
  }
  if { [get_property [lindex $paths 0] slack] eq "INF" } {
    return unconstrained
  }
  return timed
}
set unconstrained {}
set no_path 0
foreach {ports dir} [list [all_inputs -no_clocks] -from [all_outputs] -to] {
  foreach port $ports {
    switch [port_path $port $dir] {
      none { incr no_path }
      unconstrained { lappend unconstrained [get_full_name $port] }
    }
  }
}
puts $out "AMP_UNCONSTRAINED [llength $unconstrained] $no_path"
foreach n [lrange $unconstrained 0 19] {
  puts $out "AMP_UNCONSTRAINED_PORT $n"
}

# Worst slack and failing end points per corner and check (max: setup and recovery; min: hold
# and removal), over every path group.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $out "AMP_SLACK $corner $check none"
      continue
    }
    set p [lindex $paths 0]
    set slack [get_property $p slack]
    set from [get_full_name [get_property $p startpoint]]
    set to [get_full_name [get_property $p endpoint]]
    set nfail [llength [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
    puts $out [format "AMP_SLACK %s %s %.1f %d %s %s" $corner $check $slack $nfail $from $to]
    report_checks -path_delay $delay -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} -digits 1 \
      > $::env(AMP_STA_OUT).$corner.$check
  }
}
puts $out "AMP_END"
close $out
