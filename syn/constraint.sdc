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

# Port clock reference
# The flops that drive and receive a unit's ports sit on the same clock tree
# as the unit's own flops. Port delays are therefore counted from the clock
# arrival at one of the unit's flops (the first clock pin by name), so after
# clock tree synthesis they carry the unit's own insertion delay at each
# corner. Against the ideal edge, the minimum input delay would have to cover
# the whole insertion delay with hold buffers. Before clock tree synthesis the
# clock is ideal and the reference adds nothing.
set reference_names {}
foreach pin [get_pins -quiet -filter "is_clock" -of_objects \
    [get_cells -quiet -filter "ref_name !~ fake*" [all_registers -cells]]] {
  lappend reference_names [get_full_name $pin]
}
set reference {}
if {[llength $reference_names]} {
  set reference [list -reference_pin [get_pins [lindex [lsort $reference_names] 0]]]
}

set_input_delay  -max $input_max  -clock clk {*}$reference $data_inputs
set_input_delay  -min $input_min  -clock clk {*}$reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference [all_outputs]
