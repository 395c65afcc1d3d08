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

# =============================================================================
# Ports of the block
# =============================================================================

# unit inputs driven straight from the block's input ports
array set block_ports {
  urn_inreg {adc_i rd_gate_i servo_gate_i}
  urn_regs  {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i zone_i rd_gate_i}
  urn_zone  {zone_i}
  urn_mon   {rd_gate_i servo_gate_i}
  urn_obuf  {m_axis_tready_i}
}

set unit_block_ports {}
if {[info exists block_ports($::env(DESIGN_NAME))]} {
  set unit_block_ports $block_ports($::env(DESIGN_NAME))
}

# =============================================================================
# Port groups
# =============================================================================

set unit_inputs  {}
set block_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} base
  if {$base in {clk_i rst_ni}} {
    continue
  }
  if {$base in $unit_block_ports} {
    lappend block_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
set reset_port [get_ports rst_ni]

# =============================================================================
# Input and output delays
# =============================================================================

# The early input delay stands for the launching register's clock latency
# and clock-to-output time in the neighbouring unit, which a port referenced
# to the ideal clock edge leaves out.
if {[llength $unit_inputs] > 0} {
  set_input_delay -max [expr {0.40 * $clk_period}] -clock clk $unit_inputs
  set_input_delay -min 100                         -clock clk $unit_inputs
}

# Ports of the block take the block's own early delay and hold uncertainty.
# They are launched by a virtual clock on the same edges, so that the larger
# hold uncertainty applies to their paths alone.
create_clock -name clk_block -period $clk_period
set_clock_uncertainty -setup 50 -from [get_clocks clk_block] -to [get_clocks clk]
set_clock_uncertainty -hold  50 -from [get_clocks clk_block] -to [get_clocks clk]
if {[llength $block_inputs] > 0} {
  set_input_delay -max [expr {0.40 * $clk_period}] -clock clk_block $block_inputs
  set_input_delay -min 20                          -clock clk_block $block_inputs
}

# No unit holds the reset synchronizer, so rst_ni is a register output on clk
# in every unit. It takes the clock-to-output time of the library's reset flop
# at the slow and the fast corner, so that recovery and removal are timed.
set_input_delay -max 100 -clock clk $reset_port
set_input_delay -min 35  -clock clk $reset_port

set_output_delay -max [expr {0.40 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20                          -clock clk [all_outputs]

# =============================================================================
# Drive and load
# =============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $unit_inputs $block_inputs $reset_port]
set_load 2 [all_outputs]
