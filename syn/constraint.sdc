# 575 MHz, times in ps
set clock_period 1739
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

# every port but the clock, rst_n included, because the reset is deasserted
# synchronously to clk outside the block
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk $outputs
set_output_delay -min $output_min -clock clk $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
