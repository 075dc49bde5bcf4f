# ============================================================================
# units.sdc : clock and port constraints of every laid-out unit
# ============================================================================
# The ASAP7 libraries count time in picoseconds and load in femtofarads.
# The same file serves every unit, so ports are found by direction. A port
# of one unit faces a register of a neighbouring unit, so each side takes
# 30% of the period.

# ----------------------------------------------------------------------------
# Budget
# ----------------------------------------------------------------------------
set clock_period      2500
set setup_uncertainty 50
set hold_uncertainty  20
set input_delay_max   750
set input_delay_min   50
set output_delay_max  750
set output_delay_min  -50
set output_load       2.0
set driving_cell      BUFx2_ASAP7_75t_R
set driving_pin       Y
set reset_port        rst_n

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# After clock tree synthesis the propagated clock carries the skew, so hold
# keeps 20 ps for variation while setup keeps 50 ps for jitter as well.
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# ----------------------------------------------------------------------------
# Data inputs
# ----------------------------------------------------------------------------
# The reset gets its delays from the layout once placement has buffered its
# tree (pnr/reset_timing.tcl). Until then it is left without a delay, so no
# step sizes cells for an unbuffered net of several hundred loads.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_property $port name] ne $reset_port} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_driving_cell -lib_cell $driving_cell -pin $driving_pin $data_inputs

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_load $output_load [all_outputs]
