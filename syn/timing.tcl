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
set reports $::env(CHD_REPORTS)
set endpoint_limit 2000000
set depth_limit 200

# summary and every endpoint, one line each, for scripts/timing.py; the slack
# queries go first because they free the path ends of an earlier search
set worst [format %.1f [sta::worst_slack -max -corner $corner]]
set tns [format %.1f [sta::total_negative_slack -max -corner $corner]]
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

# the logic depth of a path is its count of cells between start and end
set count 0
foreach path $paths {
  set slack [format %.1f [sta::time_sta_ui [$path slack]]]
  set start [get_full_name [[[$path path] start_path] pin]]
  set end [get_full_name [$path pin]]
  set depth -
  if { $count < $depth_limit } {
    set depth [expr {[llength [[$path path] pins]] / 2 - 1}]
  }
  incr count
  puts $out "path $slack $depth [string map {" " _} $start] [string map {" " _} $end]"
}
puts $out "end"
close $out

# the worst paths in full, for reading
report_checks -path_delay max -corner $corner -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/timing_paths.txt
