# =============================================================================
# constraint.sdc : clock and port delays of every flow target
# =============================================================================

# Times in ps and capacitances in fF, the ASAP7 library units.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# A third of the period is left to the logic on the far side of each port.
# The minimum input delay is the far side's fastest clock-to-output, and the
# minimum output delay is the negative of its hold time. Both corners use them.
set input_delay_max  694
set input_delay_min  40
set output_delay_max 694
set output_delay_min 20

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# None. The reset pins are timed as data inputs, because besides the
# synchronizers they gate the APB status and irq_o combinationally.
