# ============================================================================
# reset_timing.tcl : reset input delays once the reset tree is built
# ============================================================================
# Runs before clock tree synthesis. The figures are the data input budget
# of units.sdc.

set reset_port [get_ports rst_n]

set_input_delay -max 750 -clock clk $reset_port
set_input_delay -min 50 -clock clk $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
