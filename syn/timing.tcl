source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
source [file join [file dirname [info script]] pre_place.tcl]

# unit netlists linked by module name, a unit without one as an empty module
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach netlist [concat $::env(CHD_NETLISTS) $::env(CHD_STUBS)] {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set corner WC
set hold_corner BC
set reports $::env(CHD_REPORTS)
set endpoint_limit 2000000
set depth_limit 200
set hold_passing 20

# the logic depth of a path is its count of cells between start and end
proc path_line {path count} {
  set slack [format %.1f [sta::time_sta_ui [$path slack]]]
  set start [get_full_name [[[$path path] start_path] pin]]
  set end [get_full_name [$path pin]]
  set depth -
  if { $count < $::depth_limit } {
    set depth [expr {[llength [[$path path] pins]] / 2 - 1}]
  }
  return "$slack $depth [string map {" " _} $start] [string map {" " _} $end]"
}

proc end_cell {path} {
  set pin [$path pin]
  if { [$pin is_top_level_port] } {
    return -
  }
  return [get_property [$pin instance] ref_name]
}

# a hold line also carries the end pin's requirement (the library hold time or
# the early output delay) and the clock uncertainty. OpenSTA gives no
# uncertainty on a path end, so it is taken as what the required time holds
# beyond the clock and the requirement, which is exact on the ideal clock.
proc hold_line {path count} {
  set requirement [sta::time_sta_ui [$path margin]]
  set required [sta::time_sta_ui [$path data_required_time]]
  set clock [sta::time_sta_ui [$path target_clk_delay]]
  set uncertainty [expr {$required - $clock - $requirement}]
  return "[path_line $path $count] [end_cell $path] [format %.1f $requirement] [format %.1f $uncertainty]"
}

# summaries, then every setup endpoint and every failing hold endpoint with
# the closest passing ones, one line each, for scripts/timing.py. The slack
# queries go first and each search is written out before the next, because a
# search frees the path ends of the one before it.
set worst [format %.1f [sta::worst_slack -max -corner $corner]]
set tns [format %.1f [sta::total_negative_slack -max -corner $corner]]
set hold_worst [format %.1f [sta::worst_slack -min -corner $hold_corner]]
set hold_tns [format %.1f [sta::total_negative_slack -min -corner $hold_corner]]
set period [get_property [get_clocks clk] period]
set paths [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
  -group_path_count $endpoint_limit -endpoint_path_count 1]

set out [open $reports/timing_endpoints.txt w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "corner $corner"
puts $out "period $period"
foreach stub $::env(CHD_STUBS) {
  puts $out "missing [file rootname [file tail $stub]]"
}
puts $out "endpoints [llength $paths]"
puts $out "worst_slack $worst"
puts $out "tns $tns"
set count 0
foreach path $paths {
  puts $out "path [path_line $path $count]"
  incr count
}

puts $out "hold_corner $hold_corner"
# the SDC's early input delay is the clock-to-output of the fastest flip-flop,
# the earliest a macro pin or output port can be reached from one
puts $out "hold_launch $::input_min"
puts $out "hold_worst_slack $hold_worst"
puts $out "hold_tns $hold_tns"
set count 0
set paths [find_timing_paths -path_delay min -corner $hold_corner -sort_by_slack \
  -group_path_count $endpoint_limit -endpoint_path_count 1 -slack_max 0]
foreach path $paths {
  if { [$path slack] < 0 } {
    puts $out "hold [hold_line $path $count]"
    incr count
  }
}
set paths [find_timing_paths -path_delay min -corner $hold_corner -sort_by_slack \
  -group_path_count $hold_passing -endpoint_path_count 1 -slack_min 0]
foreach path [lrange $paths 0 [expr {$hold_passing - 1}]] {
  puts $out "hold [hold_line $path $count]"
  incr count
}
puts $out "hold_listed $count"
puts $out "end"
close $out

# the worst paths in full, for reading
report_checks -path_delay max -corner $corner -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/timing_paths.txt
report_checks -path_delay min -corner $hold_corner -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/timing_hold_paths.txt
