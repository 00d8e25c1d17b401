# one clock, 360 MHz; ASAP7 libraries are in picoseconds
set clk_period 2780
set clk_port [get_ports clk_i]
create_clock -name core_clock -period $clk_period $clk_port

# port budgets as fractions of the period
# The fabric and memory controller launch and capture at the same edge. A quarter of the period
# is left to each side of a port, and the minimum values allow for the clock skew of the peer.
set in_max [expr {0.25 * $clk_period}]
set in_min 20
set out_max [expr {0.25 * $clk_period}]
set out_min -20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max $in_max -clock core_clock $data_inputs
set_input_delay -min $in_min -clock core_clock $data_inputs
set_output_delay -max $out_max -clock core_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# exceptions
# rst_ni asserts asynchronously and its release is re-timed by the two-flop reset synchronizer,
# so no path from the pin has a single-cycle requirement. A unit laid out alone takes its reset
# from that synchronizer, so there the pin keeps its input delays and is timed.
if {[string match rhn_top_* [current_design]]} {
  set_false_path -from [get_ports rst_ni]
}
