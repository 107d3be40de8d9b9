# Timing constraints of one unit laid out alone, times in ps

set period 2353

create_clock -name clk -period $period [get_ports clk]

# Jitter of the clock source and skew left over after the clock tree, as for gi_top
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets, the reason is in syn/pnr/README.rst
set input_max 600
set input_min 50
set output_max 600
set output_min 0

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

set_output_delay -max $output_max -clock clk $outputs
set_output_delay -min $output_min -clock clk $outputs
set_load 4 $outputs

# capture_in of gi_phc comes from pins of the chip with no relation to clk and passes a
# two-flop synchronizer in the hardware clock.
set async_inputs [get_ports -quiet {capture_in[*]}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# The reset reaches the asynchronous clears of thousands of registers as one net until placement
# buffers it, so it stays out of timing until then and a step after placement times it again.
set_false_path -from [get_ports rst_n]
