# Static timing of the synthesized netlist at the flow's corner (make synth, through the flow's
# "run" target so that the flow's libraries and settings apply). Before placement only data
# pins are timed: the default path group of each clock holds the setup checks of register data
# and macro input pins and of the output ports; recovery and removal checks sit in their own
# group and are not reported, as the reset nets are not yet buffered. Two views: the netlist as
# synthesized ("raw"), then after the resizer's pre-placement buffering ("buffered").
# Writes machine-readable lines (AMP_...) to $AMP_STA_OUT and full path reports next to it.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set out [open $::env(AMP_STA_OUT) w]
set detail $::env(AMP_STA_OUT).paths

proc emit { ch line } {
  puts $ch $line
}

# Slack (ps), start point and end point of a path.
proc path_line { p } {
  return [list [format "%.1f" [get_property $p slack]] \
    [get_full_name [get_property $p startpoint]] [get_full_name [get_property $p endpoint]]]
}

emit $out "AMP_CORNER $::env(CORNER)"
set clocks {}
foreach c [all_clocks] {
  lappend clocks [get_name $c]
}
set clocks [lsort $clocks]
emit $out "AMP_CLOCKS $clocks"

# Logic levels of a path: the cell outputs it passes through between its start and end points.
proc path_levels { p } {
  set pts [get_property $p points]
  set n 0
  foreach pt [lrange $pts 1 end-1] {
    if { [get_property [get_property $pt pin] direction] eq "output" } {
      incr n
    }
  }
  return $n
}

# The timing lines of one view: worst slack and failing end points per clock, the crossing
# exceptions, the worst end points with their logic levels (the report groups them by start and
# end register), every failing end point (for the summary per unit).
proc emit_timing { out clocks } {
  foreach clk $clocks {
    set paths [find_timing_paths -path_delay max -path_group $clk -group_path_count 1]
    if { [llength $paths] == 0 } {
      emit $out "AMP_WNS $clk none"
      continue
    }
    # A path object lives only until the next search: read it first.
    set line [path_line [lindex $paths 0]]
    set nfail [llength [find_timing_paths -path_delay max -path_group $clk \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
    emit $out [format "AMP_WNS %s %s %d %s" $clk [lindex $line 0] $nfail \
      [join [lrange $line 1 2] " "]]
  }

  # Clock-domain crossing exceptions (set_max_delay) form the group "path delay".
  set pd [list "path delay"]
  set paths {}
  if { [lsearch -exact [sta::path_group_names] "path delay"] >= 0 } {
    set paths [find_timing_paths -path_delay max -path_group $pd -group_path_count 1]
  }
  if { [llength $paths] > 0 } {
    set line [path_line [lindex $paths 0]]
    set n [llength [find_timing_paths -path_delay max -path_group $pd \
      -group_path_count 1000000 -endpoint_path_count 1]]
    emit $out [format "AMP_CDC %s %d %s" [lindex $line 0] $n [join [lrange $line 1 2] " "]]
  } else {
    emit $out "AMP_CDC none"
  }

  # The worst paths, one per endpoint, over both clocks, with their logic levels (the report
  # groups them by start and end register).
  set paths [find_timing_paths -path_delay max -path_group $clocks \
    -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack]
  foreach p $paths {
    emit $out "AMP_PATH [join [path_line $p] " "] [path_levels $p]"
  }
  # Every failing endpoint once (worst path to it), for the summary per unit.
  set paths [find_timing_paths -path_delay max -path_group $clocks -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0]
  foreach p $paths {
    emit $out "AMP_FAIL [join [path_line $p] " "]"
  }
}

# Full reports of the worst paths of a view, to a file next to the lines.
proc report_detail { clocks file } {
  report_checks -path_delay max -path_group $clocks -group_path_count 40 \
    -endpoint_path_count 1 -sort_by_slack -fields {fanout} -digits 1 > $file
  if { [lsearch -exact [sta::path_group_names] "path delay"] >= 0 } {
    report_checks -path_delay max -path_group [list "path delay"] -group_path_count 20 \
      -endpoint_path_count 1 -digits 1 >> $file
  }
}

# View "raw": the netlist as synthesized, high-fanout nets without buffers.
emit $out "AMP_VIEW raw"
emit_timing $out $clocks
report_detail $clocks $detail

# View "buffered": the resizer's pre-placement repair (buffer trees on high-fanout and
# overloaded nets, gate sizing; no placement, so still no wire loads) on the netlist in memory;
# nothing is written back. It separates paths that fail for want of a buffer tree, which
# placement builds, from paths with too much logic.
if { [info exists ::env(DONT_USE_CELLS)] } {
  set_dont_use $::env(DONT_USE_CELLS)
}
repair_design -pre_placement
emit $out "AMP_VIEW buffered"
emit_timing $out $clocks
report_detail $clocks $detail.buffered
emit $out "AMP_END"
close $out
