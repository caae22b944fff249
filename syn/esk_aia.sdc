# Esker-AIA timing constraints on ASAP7 (times in picoseconds, the platform's unit), for
# esk_aia_top and for each of its units laid out alone (make pnr). The clocks are the reference
# flow's: fabric 500 MHz, each cluster's hart clock 450 MHz, always-on 100 MHz. The three
# clocks, and the hart clocks of different clusters, are asynchronous to one another. Any
# shipped configuration: the number of clusters and harts is read from the ports.

set fabric_period 2000
set hart_period 2222
set aon_period 10000
# Input and output delays: half the clock period of the port's domain, on every port. Reason:
# every synchronous port of the block is registered at the boundary (the AXI register slices of
# the three AXI ports: every output from a flop, every input into a flop through one 2:1
# multiplexer and a load enable; the CSR crossings' request and response registers and the line
# synchronizers at the hart ports; flops at the always-on outputs), so the block needs little of
# the cycle at its pins and the SoC side gets the other half: its launching or capturing flop,
# the last multiplexer level of its interconnect and a buffered route of up to about a
# millimetre on ASAP7 (a few hundred picoseconds at the fabric clock). An SoC that needs more
# of the cycle adds a register slice of its own. A unit laid out alone gets the same budget at
# its ports: half the cycle for the unit, the other half for the neighbouring unit and the
# route between them (the integration guide, section "Layout", says what this covers). These
# are the maximum delays (setup).
set io_fraction 0.5
# Minimum delays (hold) model a real neighbour: a unit or SoC flop whose clock the top level's
# clock tree balances with this side's flops. Each clock's port delays are therefore measured
# from the clock's arrival at a reference flop of this side (its clock pin, the first by name
# of the flops of that clock; the ideal edge where the design has none, and before clock-tree
# synthesis, when every arrival is the ideal edge). OpenSTA keeps one reference pin per port
# and clock, so the maximum budgets above are measured from it too: that is where a balanced
# neighbour launches and captures. On that reference:
# - Input: -25 ps. The neighbour's launching flop may see its clock 25 ps before the reference,
#   and its clock-to-output delay and route are taken as 0: the earliest a change can reach
#   the port. The skew of this side's own tree against the reference and its hold times are
#   covered inside it, by the layout flow's hold repair.
# - Output: -25 ps. The neighbour's capturing flop may see its clock, its hold time included,
#   up to 25 ps after the reference: the port must not change before then.
# Two sides of a boundary thus cover a skew of up to 50 ps between their reference flops, which
# the top level's clock tree must meet (the integration guide, section "Layout").
set io_hold_skew 25
# Port electrical environment: every input (clocks excepted) driven by the platform's BUFx2 cell,
# every output loaded with 3.898 fF, the platform's own figure for a driven load in synthesis
# (the ASAP7 platform configuration's ABC_LOAD_IN_FF: a few gate inputs and a short route).
set io_driving_cell BUFx2_ASAP7_75t_R
set io_driving_pin Y
set io_load_ff 3.898

# Bits of a port bus (OpenSTA expands a bus name to its bits), or the port itself when the bus
# has one bit and the netlist writes it as a scalar; nothing when the design has no such port.
proc esk_port_bits {name} {
  return [get_ports -quiet $name]
}

# Bit index of a port bit ("name[7]" gives 7, a scalar gives 0).
proc esk_bit_index {port} {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] -> idx]} {
    return $idx
  }
  return 0
}

# ----------------------------------------------------------------------------------------------
# The design's port groups
# ----------------------------------------------------------------------------------------------
# Every port that is not a clock and not named below is in the fabric clock (for the units:
# their clk_i or clk_fabric_i). Per design: the always-on ports, the asynchronous inputs, the
# raw (unsynchronized) reset inputs, the hart ports (the single-bit-per-hart ones and the
# per-hart slices) and clock outputs. A unit's synchronized reset input (rst_ni, and the power
# controller's and gateway's reset inputs) comes from a reset synchronizer flop of the top level
# and is timed like a data input, as recovery and removal.
set design [current_design]
array set aon_names {
  esk_aia_top {qacceptn_o qdeny_o qactive_o wake_req_o rst_aon_ni}
  esk_gateway {aon_arm_i aon_freeze_i aon_activity_o aon_activity_next_o aon_recording_o
               rst_aon_ni}
  esk_power {qacceptn_o qdeny_o qactive_o wake_req_o gw_arm_o gw_freeze_o gw_activity_next_i
             gw_recording_i rst_aon_ni}
}
array set async_names {
  esk_aia_top {irq_i qreqn_i wake_ack_i}
  esk_gateway {irq_i}
  esk_power {qreqn_i wake_ack_i hart_req_valid_i}
}
array set raw_reset_names {
  esk_aia_top {rst_fabric_ni rst_aon_ni rst_hart_ni}
  esk_csr_channel {rst_fabric_ni rst_hart_ni}
}
array set hart_bit_names {
  esk_aia_top {hart_csr_req_valid_i hart_csr_req_ready_o hart_csr_rsp_valid_o
               hart_csr_rsp_ready_i hart_meip_o hart_seip_o hart_sgeip_o}
  esk_csr_channel {hart_req_valid_i hart_req_ready_o hart_rsp_valid_o hart_rsp_ready_i
                   hart_meip_o hart_seip_o hart_sgeip_o}
}
array set hart_slice_names {
  esk_aia_top {hart_csr_req_i hart_csr_rsp_o hart_geip_o}
  esk_csr_channel {hart_req_i hart_rsp_o hart_geip_o}
}
# Reason: the power controller's gated clocks of the file bank, the notifier and the clusters
# are clocks, not data: they take no output delay.
array set clock_out_names {
  esk_power {clk_bank_o clk_notifier_o clk_cluster_o}
}
foreach table {aon_names async_names raw_reset_names hart_bit_names hart_slice_names
               clock_out_names} {
  if {![info exists ${table}($design)]} {
    set ${table}($design) {}
  }
}

# ----------------------------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------------------------
# The fabric clock (clk_fabric_i, or a unit's clk_i). The CSR channel's gated cluster clocks
# (clk_cluster_i) come from the fabric clock through the power controller's clock gates: they
# are clocks of their own with the fabric period, synchronous to it (one clock group).
set fabric_port [esk_port_bits clk_fabric_i]
if {[llength $fabric_port] == 0} {
  set fabric_port [esk_port_bits clk_i]
}
set clock_groups {}
set fabric_group {}
if {[llength $fabric_port] != 0} {
  create_clock -name clk_fabric -period $fabric_period $fabric_port
  set period(clk_fabric) $fabric_period
  lappend fabric_group clk_fabric
}
foreach port [esk_port_bits clk_cluster_i] {
  set name clk_cluster_[esk_bit_index $port]
  create_clock -name $name -period $fabric_period $port
  set period($name) $fabric_period
  lappend fabric_group $name
}
if {[llength $fabric_group] != 0} {
  lappend clock_groups $fabric_group
}
if {[llength [esk_port_bits clk_aon_i]] != 0} {
  create_clock -name clk_aon -period $aon_period [get_ports clk_aon_i]
  set period(clk_aon) $aon_period
  lappend clock_groups clk_aon
}
set hart_clocks {}
foreach port [esk_port_bits clk_hart_i] {
  set c [esk_bit_index $port]
  create_clock -name clk_hart_$c -period $hart_period $port
  set period(clk_hart_$c) $hart_period
  lappend hart_clocks clk_hart_$c
  lappend clock_groups clk_hart_$c
}
set num_clusters [llength $hart_clocks]
set num_harts [llength [esk_port_bits [lindex $hart_bit_names($design) end]]]
if {$num_clusters != 0} {
  set harts_per_cluster [expr {$num_harts / $num_clusters}]
}
set all_clocks [concat {*}$clock_groups]
foreach group $clock_groups {
  foreach clk $group {
    set group_of($clk) $group
  }
}

# ----------------------------------------------------------------------------------------------
# Clock-domain crossings
# ----------------------------------------------------------------------------------------------
# Every crossing goes through the common cells (integration guide, "Clock-domain crossings"): the
# first flop of each esk_sync, and the held request and response payload registers of each
# esk_cdc_req_rsp, which the other domain captures two or more of its cycles after the toggle.
# The crossings of the block, all covered by the constraints below:
#   hart to fabric: each hart's CSR request toggle and held request payload (esk_cdc_req_rsp),
#     the hart-idle levels (esk_sync);
#   fabric to hart: each hart's CSR response toggle and held response payload, which also
#     drives hart_csr_rsp_o (esk_cdc_req_rsp), and the interrupt lines meip, seip, the guest
#     lines and sgeip (esk_sync);
#   fabric to always-on and back: the gateway's samples, active flags and frozen counts, static
#     while read (esk_sync);
#   asynchronous inputs: irq_i into the fabric and always-on synchronizers, qreqn_i (esk_sync);
#   resets: every reset input into its esk_rst_sync (a false path below).
# The clock groups are declared asynchronous. -allow_paths keeps the crossing paths timed so
# that the maximum delays below apply: without it OpenSTA treats the groups as false paths,
# which would take precedence over any maximum delay.
if {[llength $clock_groups] > 1} {
  set clock_group_args {}
  foreach group $clock_groups {
    lappend clock_group_args -group [get_clocks $group]
  }
  set_clock_groups -asynchronous -allow_paths -name esk_async {*}$clock_group_args
}

# Reason: unrelated clocks have no phase relationship, so the setup check of a crossing is
# replaced by a data-path-only maximum delay of one receiving-clock period (clock latency
# ignored). It bounds the payload skew against the toggle and keeps the synchronizer latency
# figures of the common-cell specification; the receiving side does not use the payload before
# its synchronizer has passed the toggle.
# Reason for the hold false path: a hold check between unrelated clocks has no meaning; the
# synchronizer's first flop may go metastable by design and the payloads are held stable.
foreach from_clk $all_clocks {
  foreach to_clk $all_clocks {
    if {$group_of($from_clk) eq $group_of($to_clk)} {
      continue
    }
    set_max_delay -ignore_clock_latency -from [get_clocks $from_clk] -to [get_clocks $to_clk] \
        $period($to_clk)
    set_false_path -hold -from [get_clocks $from_clk] -to [get_clocks $to_clk]
  }
}

# ----------------------------------------------------------------------------------------------
# Test and reset inputs
# ----------------------------------------------------------------------------------------------
# Reason: test_en_i is static outside scan test and tied to 0 in functional mode; timing the
# functional mode means the clock gates follow their functional enables.
if {[llength [esk_port_bits test_en_i]] != 0} {
  set_case_analysis 0 [get_ports test_en_i]
}

# Reason: the raw reset inputs are asserted asynchronously and released through an esk_rst_sync
# in each domain; they reach only the asynchronous reset pins of those synchronizers (each
# cluster's hart synchronizer takes the AND of the fabric and the cluster reset), where no
# clocked check applies. The synchronized resets are timed as recovery and removal once they
# are buffered, in the layout flow.
set reset_ports {}
foreach name $raw_reset_names($design) {
  set reset_ports [concat $reset_ports [esk_port_bits $name]]
}
if {[llength $reset_ports] != 0} {
  set_false_path -from $reset_ports
}

# ----------------------------------------------------------------------------------------------
# Input and output delays
# ----------------------------------------------------------------------------------------------
# Ports given a delay (or a clock) so far, by full name; the fabric clock takes the rest.
array set done_port {}
# The reference flop of each clock: the clock pin of the first, by full name, of the
# edge-triggered flops that the clock reaches.
array set io_reference {}
foreach clk $all_clocks {
  set names {}
  foreach pin [all_registers -clock [get_clocks $clk] -clock_pins -edge_triggered] {
    lappend names [get_full_name $pin]
  }
  if {[llength $names] != 0} {
    set io_reference($clk) [get_pins [lindex [lsort $names] 0]]
  }
}
proc esk_io_delay {clk ports} {
  global period io_fraction io_hold_skew io_reference done_port
  set delay [expr {$period($clk) * $io_fraction}]
  set ref {}
  if {[info exists io_reference($clk)]} {
    set ref [list -reference_pin $io_reference($clk)]
  }
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max $delay -clock [get_clocks $clk] {*}$ref $port
      set_input_delay -min [expr {-$io_hold_skew}] -clock [get_clocks $clk] {*}$ref $port
    } else {
      set_output_delay -max $delay -clock [get_clocks $clk] {*}$ref $port
      set_output_delay -min [expr {-$io_hold_skew}] -clock [get_clocks $clk] {*}$ref $port
    }
    set done_port([get_full_name $port]) 1
  }
}
foreach clk $all_clocks {
  foreach src [get_property [get_clocks $clk] sources] {
    set done_port([get_full_name $src]) 1
  }
}
foreach name $clock_out_names($design) {
  foreach port [esk_port_bits $name] {
    set done_port([get_full_name $port]) 1
  }
}

# Always-on domain: the Q-channel outputs, the wake requests, the always-on reset, and a unit's
# ports to and from the always-on slices.
foreach name $aon_names($design) {
  esk_io_delay clk_aon [esk_port_bits $name]
}

# Asynchronous inputs: the wired sources irq_i (sampled by always-on and fabric synchronizers),
# qreqn_i and wake_ack_i, and at the power controller the raw CSR request valids of the harts.
# They have no clock relationship, so there is no external delay to budget: the delay is 0
# against the always-on clock, and the path into each synchronizer is bounded like any crossing
# (one receiving-clock period, the maximum delays above). The arrival time within that window
# is part of the synchronizer latency. Reason for the hold false path: an asynchronous input
# may change at any time, so a hold check on it has no meaning (as between unrelated clocks).
foreach name $async_names($design) {
  foreach port [esk_port_bits $name] {
    set_input_delay 0 -clock [get_clocks clk_aon] $port
    set_false_path -hold -from $port
    set done_port([get_full_name $port]) 1
  }
}

# Hart domain: every hart port against its cluster's clock (hart h is in cluster
# h / harts_per_cluster). Packed per-hart buses carry hart h in bit h; the buses of unpacked
# per-hart arrays (the CSR payloads and the guest lines) are flattened with hart 0 in the most
# significant slice.
foreach name $hart_bit_names($design) {
  foreach port [esk_port_bits $name] {
    set h [esk_bit_index $port]
    esk_io_delay clk_hart_[expr {$h / $harts_per_cluster}] [list $port]
  }
}
foreach name $hart_slice_names($design) {
  set bits [esk_port_bits $name]
  set slice [expr {[llength $bits] / $num_harts}]
  foreach port $bits {
    set h [expr {$num_harts - 1 - [esk_bit_index $port] / $slice}]
    esk_io_delay clk_hart_[expr {$h / $harts_per_cluster}] [list $port]
  }
}
foreach port [esk_port_bits rst_hart_ni] {
  esk_io_delay clk_hart_[esk_bit_index $port] [list $port]
}

# Fabric domain: every other port (the three AXI ports, the test and reset inputs of the block;
# a unit's ports to and from the other fabric units).
foreach port [concat [all_inputs] [all_outputs]] {
  if {![info exists done_port([get_full_name $port])]} {
    esk_io_delay clk_fabric [list $port]
  }
}

# ----------------------------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------------------------
set_driving_cell -lib_cell $io_driving_cell -pin $io_driving_pin [all_inputs -no_clocks]
set_load $io_load_ff [all_outputs]
