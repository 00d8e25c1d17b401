# one clock, 360 MHz; ASAP7 libraries are in picoseconds
set clk_period 2777
set clk_port [get_ports clk_i]
create_clock -name core_clock -period $clk_period $clk_port

# port budgets as fractions of the period
# The fabric, the memory controller and the APB bridge launch and capture at the same edge. A
# port that ends or starts in a flop leaves 60% of the period to the peer. The minimum values
# allow for the clock skew of the peer.
set registered_max [expr {0.6 * $clk_period}]
set same_cycle_max [expr {0.25 * $clk_period}]
set in_min 20
set out_min -20

# A unit laid out alone meets other units, not the fabric, at most of its ports, and logic on
# both sides of such a port must fit in one period. Every port of a unit therefore gets half the
# period outside it, so a path from a flop through logic to a port and on through the peer's logic
# to a flop never needs more than the period.
# Its peers sit on the same clock tree, so its port delays are taken from the clock's arrival at
# one of its own flops. A unit's receive buffers and other input flops then need no hold buffers
# against a peer that launches at the clock's ideal edge.
set unit_max [expr {0.5 * $clk_period}]
set whole_block [expr {[string match rhn_top_* [current_design]] || [current_design] eq "rhn_l2_top"}]
if {$whole_block} {
  set port_max $registered_max
  set port_clock {}
} else {
  set port_max $unit_max
  set port_clock [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

# ports of one top only; the other top has none of them
proc rhn_ports {patterns} {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend ports $port
    }
  }
  return $ports
}

# inputs
# Link-up, credit returns and APB are registered at the port. Flits and their valids are
# written straight into the receive buffers, and AXI R and B go into their own registers.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max $port_max -clock core_clock {*}$port_clock $data_inputs
set_input_delay -min $in_min -clock core_clock {*}$port_clock $data_inputs

# AXI ready is used in the cycle it is seen, as the handshake requires. It reaches only the
# pointers of the AR and AW queues of four entries, the W queue of two beats and the sent flags,
# so it keeps a quarter period.
set axi_ready [rhn_ports {m_axi_awready_i m_axi_wready_i m_axi_arready_i}]
if {[llength $axi_ready] > 0} {
  set_input_delay -max $same_cycle_max -clock core_clock {*}$port_clock $axi_ready
  set_input_delay -min $in_min -clock core_clock {*}$port_clock $axi_ready
}

# outputs
# Every output leaves a flop, except the AXI request channels, which leave their queue head
# through one multiplexer and an empty compare, and keep a quarter period for it.
set_output_delay -max $port_max -clock core_clock {*}$port_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock {*}$port_clock [all_outputs]

set axi_requests [rhn_ports {m_axi_aw*_o m_axi_w*_o m_axi_ar*_o m_axi_rready_o}]
if {[llength $axi_requests] > 0} {
  set_output_delay -max $same_cycle_max -clock core_clock {*}$port_clock $axi_requests
  set_output_delay -min $out_min -clock core_clock {*}$port_clock $axi_requests
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# exceptions
# rst_ni asserts asynchronously and its release is re-timed by the two-flop reset synchronizer,
# so no path from the pin of a top has a single-cycle requirement. A unit laid out alone takes its
# reset from that synchronizer, so there the pin is timed like any other input.
if {$whole_block} {
  set_false_path -from [get_ports rst_ni]
}

# A path that enters a unit and leaves it through logic alone (the victim take and allocation of
# rhn_ingress, for example) joins the logic of two other units in one cycle, and no split of the
# period between three units can be checked on one of them. Such paths are left out of the timing
# of a unit laid out alone and are timed in the assembled block, which make gate synthesizes and
# times.
if {!$whole_block} {
  set_false_path -from [all_inputs] -to [all_outputs]
}
