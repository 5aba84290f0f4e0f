# 575 MHz in ps, the flow takes the period for ABC from the clk_period line
set clk_period 1739
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min 0
set reset_transition 20

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

# every port but the clock, rst_n included, because the reset is deasserted
# synchronously to clk outside the block
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk $outputs
set_output_delay -min $output_min -clock clk $outputs

# rst_n gets a fixed transition instead of a driving cell. Until the resizer
# buffers it after placement the reset is one net of some hundred thousand
# pins, and a driving cell would time it as a 13 ns data path that the flow
# tries to repair. Once the tree is built its recovery and removal are timed.
set data_inputs {}
foreach port $inputs {
  if { [get_full_name $port] ne "rst_n" } {
    lappend data_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_input_transition $reset_transition [get_ports rst_n]
set_load 2.0 $outputs
