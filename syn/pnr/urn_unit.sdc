# =============================================================================
# urn_unit.sdc
# Clock and port constraints of one unit in layout
# =============================================================================

# ASAP7 libraries are in picoseconds
set clk_period  1739
set clk_port    [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  10 [get_clocks clk]

# data ports: reset and clock excluded
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}

# The early input delay stands for the launching register's clock latency
# and clock-to-output time in the neighbouring unit, which a port referenced
# to the ideal clock edge leaves out.
set_input_delay  -max [expr {0.40 * $clk_period}] -clock clk $data_inputs
set_input_delay  -min 100                         -clock clk $data_inputs
set_output_delay -max [expr {0.40 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20                          -clock clk [all_outputs]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Reset is asynchronous into the synchronizer, so its arrival is not timed.
set_false_path -from [get_ports rst_ni]
