# 575 MHz in ps, the flow takes the period for ABC from the clk_period line
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

# Every port but the clock meets a register of the neighbouring block on the
# same clock, rst_n included, because the reset is released synchronously to
# clk outside the block. A path across a boundary is laid out in two halves, so
# each side gets half of the period and the two budgets add up to one period.
set input_max [expr {0.50 * $clk_period}]
set output_max [expr {0.50 * $clk_period}]

# The early input delay is the clock-to-output of the fastest neighbour
# flip-flop with only a wire after it: DFFHQNx1_ASAP7_75t_R at the fast corner,
# 32.2 ps at its smallest slew and load. The early output delay asks the same
# of this block, so its outputs hold that long after the edge for the input
# of the neighbour.
set input_min 32
set output_min [expr {-$input_min}]

# The neighbour's flip-flops hang on the same balanced clock tree, so the port
# delays are taken from the clock at one of the block's own flip-flops. Before
# clock tree synthesis that is the ideal edge; after it every port is timed
# with the tree's insertion delay on both sides, instead of hold at the inputs
# and setup at the outputs losing that delay.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max $input_max -clock clk -reference_pin $reference $inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference $inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference $outputs
set_output_delay -min $output_min -clock clk -reference_pin $reference $outputs

# port drive and load
set data_inputs {}
foreach port $inputs {
  if { [get_full_name $port] ne "rst_n" } {
    lappend data_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $outputs

# rst_n gets a 20 ps edge instead of a driving cell. Before global placement
# the reset is one unbuffered net to every flip-flop, which a driving cell
# would time as a 13 ns path that the flow tries to repair. Global placement
# puts a buffer on the port and the resizer builds the reset tree from it for
# the capacitance and slew limits, so from then on the tree is timed as it is
# built, and its recovery and removal at every flip-flop are checked against
# the delays above.
set_input_transition 20 [get_ports rst_n]
