# ============================================================================
# cq_bposd.sdc : clock and port constraints of cq_bposd
# ============================================================================
# The ASAP7 libraries count time in picoseconds and load in femtofarads.

# ----------------------------------------------------------------------------
# Budget
# ----------------------------------------------------------------------------
set clock_period      2500
set clock_uncertainty 50
set input_delay_max   750
set input_delay_min   50
set output_delay_max  750
set output_delay_min  0
set output_load       2.0
set driving_cell      BUFx2_ASAP7_75t_R
set driving_pin       Y

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# ----------------------------------------------------------------------------
# Data inputs
# ----------------------------------------------------------------------------
set data_inputs [list \
    s_syn_tvalid s_syn_tdata* s_syn_tuser s_syn_tlast m_frame_tready \
    s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* s_apb_pwdata* s_apb_pstrb*]

set_input_delay -max $input_delay_max -clock clk [get_ports $data_inputs]
set_input_delay -min $input_delay_min -clock clk [get_ports $data_inputs]
set_driving_cell -lib_cell $driving_cell -pin $driving_pin [get_ports $data_inputs]

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_load $output_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The synchronous reset fans out to every control register and is not
# buffered until placement, so before placement it is left untimed. The
# layout flow times it once the reset tree exists.
set_false_path -from [get_ports rst_n]
