source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source [file join [file dirname [info script]] pre_place.tcl]

# The reset is one unbuffered net of thousands of pins until the resizer builds
# its tree after placement, so paths from its port are left to the layout.
set_false_path -from [get_ports rst_n]

set corner WC
set reports $::env(REPORTS_DIR)
set endpoint_limit 2000000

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
puts $out "endpoints [llength $paths]"
puts $out "worst_slack $worst"
puts $out "tns $tns"
foreach path $paths {
  set slack [format %.1f [sta::time_sta_ui [$path slack]]]
  set start [get_full_name [[[$path path] start_path] pin]]
  set end [get_full_name [$path pin]]
  puts $out "path $slack [string map {" " _} $start] [string map {" " _} $end]"
}
puts $out "end"
close $out

# the worst paths in full, for reading
report_checks -path_delay max -corner $corner -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/timing_paths.txt
