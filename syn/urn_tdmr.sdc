# =============================================================================
# urn_tdmr.sdc
# Clock and port constraints of the combiner
# =============================================================================

# ASAP7 libraries are in picoseconds
set clk_period  1739
set clk_port    [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

# ports: separate maximum and minimum delays, reset excluded
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay  -max [expr {0.40 * $clk_period}] -clock clk $data_inputs
set_input_delay  -min 20                          -clock clk $data_inputs
set_output_delay -max [expr {0.40 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20                          -clock clk [all_outputs]

# Reset is asynchronous into the synchronizer, so its arrival is not timed.
set_false_path -from [get_ports rst_ni]
