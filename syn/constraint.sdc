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
#
# The far side is clocked by the same tree, so its registers launch about one
# insertion delay after the clock reaches this block's port, where the port
# delays are referenced. The minimum input delay is therefore the far side's
# insertion delay at the slow corner (153 ps in the frame unit's layout by
# make pnr, deeper in larger blocks, so 250 ps is allowed) plus its fastest
# clock-to-output. Without it, hold at the inputs is over-repaired
# with one buffer chain per input bit. The minimum output delay asks for no
# more than the far side's hold time, because this block's launch already
# carries its own insertion delay.
set input_delay_max  694
set input_delay_min  300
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
