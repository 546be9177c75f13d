# Timing constraints of vg_tsn_mac (ASAP7: times in picoseconds), for the whole design
# (vg_tsn_mac_gateway, vg_tsn_mac_sensor) and for one unit laid out as its own block (make pnr
# with syn/config_unit.mk, which exports VG_BLOCK; see the unit section at the end).
# Four clocks at the specification's rates (PMA clocks at the 25G rate, 402.83 MHz). Top-level
# ports get 30% of the period as maximum external delay on each side and 0 as minimum.
set clk_host_period   4000
set clk_core_period   2560
set clk_pma_period    2482
set vg_block [expr {[info exists ::env(VG_BLOCK)] ? $::env(VG_BLOCK) : ""}]

if {$vg_block == ""} {
create_clock -name clk_host   -period $clk_host_period [get_ports clk_host]
create_clock -name clk_core   -period $clk_core_period [get_ports clk_core]
create_clock -name clk_tx_pma -period $clk_pma_period  [get_ports clk_tx_pma]
create_clock -name clk_rx_pma -period $clk_pma_period  [get_ports clk_rx_pma]
} else {
  # A unit: each clock on the unit's ports of that clock. The gated core clock and the ungated
  # one (clk_core_aon) are the same top-level clock on two ports, so both carry clk_core.
  # A sub-unit block (a module inside a unit past one layout run, laid out on its own) has one
  # clock port, clk; vg_sub_clock names the top-level clock that its unit connects to it.
  set vg_sub_clock {fec_dec_align clk_rx_pma fec_dec_syn clk_rx_pma fec_dec_trap clk_rx_pma
    fec_dec_lock clk_rx_pma fec_dec_out clk_rx_pma}
  set vg_sub [dict exists $vg_sub_clock $vg_block]
  foreach {name period ports} [list clk_host $clk_host_period {clk_host} \
      clk_core $clk_core_period {clk_core clk_core_aon} \
      clk_tx_pma $clk_pma_period {clk_tx_pma} clk_rx_pma $clk_pma_period {clk_rx_pma}] {
    if {$vg_sub} {
      set cp {}
      if {[dict get $vg_sub_clock $vg_block] == $name} { set cp [get_ports clk] }
    } else {
      set cp [get_ports -quiet $ports]
    }
    if {[llength $cp] > 0} { create_clock -name $name -period $period $cp }
  }
}

# Crossings. The four domains are asynchronous; every crossing goes through a common cell
# (two-flop synchronizer, request/acknowledge handshake, or gray-coded FIFO pointers with the
# FIFO data held stable while the pointer crosses). A clock-group exception would leave those
# paths untimed; instead each crossing is bounded by the smaller period of its two clocks, with
# clock latency ignored, so that a gray pointer's bits and a handshake's held data arrive
# within one destination cycle of each other. Hold is not checked across asynchronous clocks:
# the synchronizer's first flop resolves any sampling point.
set vg_clocks {}
foreach c [get_clocks *] { lappend vg_clocks [get_name $c] }
foreach from $vg_clocks {
  foreach to $vg_clocks {
    if {$from == $to} { continue }
    set p_from [get_property [get_clocks $from] period]
    set p_to   [get_property [get_clocks $to] period]
    set bound  [expr {$p_from < $p_to ? $p_from : $p_to}]
    set_max_delay $bound -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

if {$vg_block == ""} {
# Top-level port delays, maximum and minimum apart. The maximum (setup) is 30% of the period on
# each side. The minimum (hold) is 0, because no hold figure of the SoC side is known (the
# earliest change of a driving register after the clock edge, the hold time of a receiving
# one): an input is checked as if it changed at the clock edge itself, an output as if its
# receiver had no hold time. A receiver with hold time Th needs a minimum output delay of -Th;
# the integrator sets both minima from the SoC's figures (integration guide, "Constraints (SDC
# intent)"). A delay given without -max or -min would be the minimum as well, crediting every
# port path with 30% of the period in the hold check.
# vg_in_delay, vg_out_delay <clock> <maximum> <ports>: the maximum, then the minimum 0 added
# against the same clock (-add_delay keeps the maximum).
proc vg_in_delay {clk d ports} {
  set_input_delay -max $d -clock $clk $ports
  set_input_delay -min 0 -clock $clk -add_delay $ports
}
proc vg_out_delay {clk d ports} {
  set_output_delay -max $d -clock $clk $ports
  set_output_delay -min 0 -clock $clk -add_delay $ports
}
# Each pattern can match ports of both directions (an AXI4-Stream bus has TREADY against the
# data), so inputs and outputs are selected separately.
proc vg_io {clk period ports} {
  set d [expr {0.3 * $period}]
  foreach p $ports {
    set ins  [get_ports -quiet $p -filter "direction == input"]
    set outs [get_ports -quiet $p -filter "direction == output"]
    if {[llength $ins] > 0} { vg_in_delay $clk $d $ins }
    if {[llength $outs] > 0} { vg_out_delay $clk $d $outs }
  }
}

vg_io clk_host $clk_host_period {
  s_axis_tx_* host_tx_space* m_axis_rx_* m_axis_cpl_* apb_* irq quiesce_accept quiesce_deny wake
}
vg_io clk_core $clk_core_period {pps_out}
vg_io clk_tx_pma $clk_pma_period {pma_tx_data*}
vg_io clk_rx_pma $clk_pma_period {pma_rx_data*}

# Asynchronous inputs, synchronized inside: resets, signal detect, quiesce request, capture.
# They are timed against the clock of their first synchronizer with the same 30% maximum and
# the minimum 0.
vg_in_delay clk_host [expr {0.3 * $clk_host_period}] \
  [get_ports {rst_host_n quiesce_req dft_cg_test_en}]
vg_in_delay clk_core [expr {0.3 * $clk_core_period}] [get_ports {rst_core_n capture_in}]
vg_in_delay clk_tx_pma [expr {0.3 * $clk_pma_period}] [get_ports rst_tx_pma_n]
vg_in_delay clk_rx_pma [expr {0.3 * $clk_pma_period}] \
  [get_ports {rst_rx_pma_n pma_rx_signal_detect}]

# Mission mode: dft_cg_test_en is a static test-mode control, tied to 0 in functional operation
# (it forces every clock gate open and the gates' run levels high for scan). Functional timing
# is analysed with it at 0; test-mode timing (scan shift and capture with the gates open) is a
# separate DFT analysis that this flow does not run. Without the case setting, its port delay
# would time paths through every unit's run mask that never toggle in mission mode.
set_case_analysis 0 [get_ports dft_cg_test_en]
} else {
  # Unit ports. A top-level path through a unit boundary runs from a register in the driving
  # unit through its logic to the port, over the top-level wire (and the clock skew between
  # the two blocks) to the receiving unit's port and through its logic to a register. With
  # output delay O at the driver's port and input delay I at the receiver's, each side is
  # timed to P - O and P - I; the two sides and the wire fit one period P when O + I >= P + w.
  # The budget: O = I = 55% of the period (each unit's side 45%, w = 10% of P for the
  # top-level wire and skew: 248 ps at the PMA clocks). Minimum delays are 0. A minimum input
  # delay is taken at a register clock pin of the block (-reference_pin, the first register
  # of that clock): the driving register of the other unit is clocked from the same top-level
  # tree, which balances the blocks' clock pins, so its launch is no earlier than this
  # block's own clock insertion delay; its clock-to-output delay (about 20 ps at BC) is the
  # allowance for the skew between the two blocks' trees and between this block's sinks,
  # which the top-level clock tree must keep below it (integration guide). Measured against
  # the ideal clock edge instead, every port-to-register path without logic needs the whole
  # insertion delay (about 110 ps at WC) in hold buffers: the merge unit's clock-tree step
  # stopped at the resizer's buffer limit. A minimum output delay stays at the ideal edge.
  # OpenSTA keeps one reference pin per port delay and clock, so the maximum input delays are
  # taken at that pin as well: an input's setup arrival then includes the insertion delay
  # (about 150 ps at WC), stricter than the budget above.
  # A unit port is not tagged with its domain in the RTL, so every non-clock port gets the
  # delay against every clock of its block (-add_delay), its own domain among them, and the
  # delay is 55% of the block's shortest period P_min. Against its own clock a path then gets
  # P - 0.55 P_min, against another clock the crossing bound above less 0.55 P_min; the
  # tightest of these is 0.45 P_min, which is the budget for a port of the shortest-period
  # domain and stricter than it for a port of a slower domain (the host ports of the blocks
  # that also have the core clock: 1152 ps instead of 1800 ps).
  set vg_budget 0.55
  set vg_clk_names {clk_host clk_core clk_core_aon clk_tx_pma clk_rx_pma}
  if {$vg_sub} { set vg_clk_names {clk} }
  set vg_ins {}
  foreach p [get_ports -quiet * -filter "direction == input"] {
    if {[lsearch -exact $vg_clk_names [get_name $p]] < 0} { lappend vg_ins $p }
  }
  set vg_outs [get_ports -quiet * -filter "direction == output"]
  set vg_pmin {}
  foreach c $vg_clocks {
    set pc [get_property [get_clocks $c] period]
    if {$vg_pmin == "" || $pc < $vg_pmin} { set vg_pmin $pc }
  }
  set d [expr {$vg_budget * $vg_pmin}]
  set vg_add {}
  foreach c $vg_clocks {
    if {[llength $vg_ins] > 0} {
      set_input_delay -max $d -clock $c {*}$vg_add $vg_ins
      set vg_ref [lindex [all_registers -clock $c -clock_pins] 0]
      if {$vg_ref != ""} {
        set_input_delay -min 0 -clock $c -add_delay -reference_pin $vg_ref $vg_ins
      } else {
        set_input_delay -min 0 -clock $c -add_delay $vg_ins
      }
    }
    if {[llength $vg_outs] > 0} {
      set_output_delay -max $d -clock $c {*}$vg_add $vg_outs
      set_output_delay -min 0 -clock $c -add_delay $vg_outs
    }
    set vg_add -add_delay
  }
  # Mission mode, as at the top level (the power unit has the test-mode port).
  set vg_dft [get_ports -quiet dft_cg_test_en]
  if {[llength $vg_dft] > 0} { set_case_analysis 0 $vg_dft }
}
