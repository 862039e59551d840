# =============================================================================
# constraint.sdc : 480 MHz clock, port delays, drive and load
# =============================================================================

# The time unit is the picosecond. The flow takes abc's delay target from a
# line of exactly this form, so the name clk_period must stay.
set clk_period 2083

# Ports
# Every port other than the clock sees 30% of the period as its maximum delay.
# The minimum delays are zero on inputs and outputs alike. An output is
# checked for hold with no credit from the wire, so it promises only that its
# data holds until the clock edge, and an input must assume no more than that,
# or a path between two units would pass hold in each unit and fail between
# them.
set input_max  [expr {round(0.30 * $clk_period)}]
set output_max [expr {round(0.30 * $clk_period)}]
set output_min 0
set input_min  $output_min

create_clock -name clk -period $clk_period [get_ports clk]

# Clock uncertainty
# The margins stand for source jitter and for the clock tree between units,
# which a unit laid out alone does not see. They hold at every stage and
# corner.
set setup_uncertainty 50
set hold_uncertainty  20

set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# Port drive and load
# Inputs are driven by the platform's synthesis driver cell, and outputs carry
# the load that the platform gives synthesis (ABC_LOAD_IN_FF, in fF).
set driving_cell BUFx2_ASAP7_75t_R
set driving_pin  Y
set output_load  3.898

set_driving_cell -lib_cell $driving_cell -pin $driving_pin $data_inputs
set_load $output_load [all_outputs]

# Port clock reference
# The flops that drive and receive a unit's ports sit on the same clock tree
# as the unit's own flops. Port delays are therefore counted from the clock
# arrival at one of the unit's flops (the first clock pin by name), so after
# clock tree synthesis they carry the unit's own insertion delay at each
# corner. Before clock tree synthesis the clock is ideal and the reference
# adds nothing. A unit without a flop stops here, because its port delays
# would otherwise fall back to the ideal edge and its hold checks would lose
# the insertion delay.
set reference_names {}
foreach pin [get_pins -quiet -filter "is_clock" -of_objects \
    [get_cells -quiet -filter "ref_name !~ fake*" [all_registers -cells]]] {
  lappend reference_names [get_full_name $pin]
}
if {![llength $reference_names]} {
  error "constraint.sdc: no flop to serve as the port clock reference"
}
set reference [list -reference_pin [get_pins [lindex [lsort $reference_names] 0]]]

set_input_delay  -max $input_max  -clock clk {*}$reference $data_inputs
set_input_delay  -min $input_min  -clock clk {*}$reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference [all_outputs]
