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
# The far side is another unit on the same clock tree. At the hold corner its
# clock is taken to arrive at least far_insertion after the edge at this
# block's clock pin, where the port delays are referenced (every unit laid
# out so far has 63 ps or more there). Both minimum delays follow from that
# one model: an input changes no earlier than that insertion plus the far
# side's fastest clock-to-output, and an output must hold until that
# insertion plus the far side's hold time, which SDC writes as a negative
# minimum output delay.
set far_insertion    60
set far_clock_to_out 20
set far_hold         20

set input_delay_max  694
set input_delay_min  [expr {$far_insertion + $far_clock_to_out}]
set output_delay_max 694
set output_delay_min [expr {-($far_insertion + $far_hold)}]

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

# The reset pins of the top are asynchronous and reach only the first flop of
# their reset controllers, so no path from them is timed. In a unit the reset
# ports carry an internal reset from a controller's flop and stay timed.
if {[llength [get_ports -quiet presetn_i]] > 0} {
  set_false_path -from [get_ports {rst_ni presetn_i}]
}
