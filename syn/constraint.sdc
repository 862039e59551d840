# =============================================================================
# constraint.sdc : 480 MHz clock and port delays
# =============================================================================

# The time unit is the picosecond. The flow takes abc's delay target from a
# line of exactly this form, so the name clk_period must stay.
set clk_period 2083

# Ports
# Every port other than the clock sees 30% of the period as its maximum delay
# and 5% as its minimum delay on inputs (a driving flop's clock to output).
# Outputs get no minimum delay, so a receiving flop's hold is checked with no
# credit from the wire.
set input_max  [expr {round(0.30 * $clk_period)}]
set input_min  [expr {round(0.05 * $clk_period)}]
set output_max [expr {round(0.30 * $clk_period)}]
set output_min 0

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
