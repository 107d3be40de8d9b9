# Timing constraints of gi_top, times in ps (the unit of the ASAP7 libraries)

set period 2353

create_clock -name clk -period $period [get_ports clk]

# Jitter of the clock source and skew left over after the clock tree
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets, the reasons are in syn/README.rst
set input_max 600
set input_min 50
set output_max 600
set output_min 0

set mac_inputs [get_ports {
  mac_rx_tvalid[*] mac_rx_tdata[*] mac_rx_tkeep[*] mac_rx_tlast[*] mac_rx_terror[*]
  mac_rx_sof_cycle[*] mac_rx_sof_subns[*] mac_tx_tready[*] mac_tx_slot_subns[*]
}]
set fabric_inputs [get_ports {
  fab_rx_tready[*] fab_tx_tvalid[*] fab_tx_tdata[*] fab_tx_tkeep[*] fab_tx_tlast[*]
  fab_tx_meta_valid[*] fab_tx_meta[*]
}]
set apb_inputs [get_ports {psel penable pwrite paddr[*] pwdata[*] pstrb[*] pprot[*]}]
set async_inputs [get_ports {rst_n link_up[*] capture_in[*]}]

set mac_outputs [get_ports {mac_tx_tvalid[*] mac_tx_tdata[*] mac_tx_tkeep[*] mac_tx_tlast[*]}]
set fabric_outputs [get_ports {
  fab_rx_tvalid[*] fab_rx_tdata[*] fab_rx_tkeep[*] fab_rx_tlast[*] fab_rx_record[*] fab_tx_tready[*]
}]
set apb_outputs [get_ports {pready prdata[*] pslverr}]
set misc_outputs [get_ports {cycle_count[*] engine_ready pps_out irq}]

# Input delays
foreach group [list $mac_inputs $fabric_inputs $apb_inputs $async_inputs] {
  set_input_delay -max $input_max -clock clk $group
  set_input_delay -min $input_min -clock clk $group
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $group
}

# Output delays
foreach group [list $mac_outputs $fabric_outputs $apb_outputs $misc_outputs] {
  set_output_delay -max $output_max -clock clk $group
  set_output_delay -min $output_min -clock clk $group
  set_load 4 $group
}

# Asynchronous inputs
# rst_n asserts at any time and reaches only the reset synchronizer, whose last stage
# releases every other reset in step with clk.
set_false_path -from [get_ports rst_n]

# link_up follows the MAC link state at any time and passes a two-flop synchronizer per port.
set_false_path -from [get_ports {link_up[*]}]

# capture_in comes from pins of the chip with no relation to clk and passes a two-flop
# synchronizer in the hardware clock.
set_false_path -from [get_ports {capture_in[*]}]
