# Esker-AIA timing constraints for esk_aia_top on ASAP7 (times in picoseconds, the platform's
# unit). The clocks are the reference flow's: fabric 500 MHz, each cluster's hart clock 450 MHz,
# always-on 100 MHz. The three clocks, and the hart clocks of different clusters, are
# asynchronous to one another. Any shipped configuration: the number of clusters and harts is
# read from the ports.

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
# of the cycle adds a register slice of its own.
set io_fraction 0.5

# Bits of a port bus (OpenSTA expands a bus name to its bits), or the port itself when the bus
# has one bit and the netlist writes it as a scalar.
proc esk_port_bits {name} {
  return [get_ports $name]
}

# Bit index of a port bit ("name[7]" gives 7, a scalar gives 0).
proc esk_bit_index {port} {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] -> idx]} {
    return $idx
  }
  return 0
}

# ----------------------------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------------------------
create_clock -name clk_fabric -period $fabric_period [get_ports clk_fabric_i]
create_clock -name clk_aon -period $aon_period [get_ports clk_aon_i]

set hart_clocks {}
foreach port [esk_port_bits clk_hart_i] {
  set c [esk_bit_index $port]
  create_clock -name clk_hart_$c -period $hart_period $port
  lappend hart_clocks clk_hart_$c
}
set num_clusters [llength $hart_clocks]
set num_harts [llength [esk_port_bits hart_meip_o]]
set harts_per_cluster [expr {$num_harts / $num_clusters}]

set all_clocks [concat clk_fabric clk_aon $hart_clocks]
set period(clk_fabric) $fabric_period
set period(clk_aon) $aon_period
foreach clk $hart_clocks {
  set period($clk) $hart_period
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
# The clocks are declared asynchronous. -allow_paths keeps the crossing paths timed so that
# the maximum delays below apply: without it OpenSTA treats the groups as false paths, which
# would take precedence over any maximum delay.
set clock_group_args {}
foreach clk $all_clocks {
  lappend clock_group_args -group [get_clocks $clk]
}
set_clock_groups -asynchronous -allow_paths -name esk_async {*}$clock_group_args

# Reason: unrelated clocks have no phase relationship, so the setup check of a crossing is
# replaced by a data-path-only maximum delay of one receiving-clock period (clock latency
# ignored). It bounds the payload skew against the toggle and keeps the synchronizer latency
# figures of the common-cell specification; the receiving side does not use the payload before
# its synchronizer has passed the toggle.
# Reason for the hold false path: a hold check between unrelated clocks has no meaning; the
# synchronizer's first flop may go metastable by design and the payloads are held stable.
foreach from_clk $all_clocks {
  foreach to_clk $all_clocks {
    if {$from_clk eq $to_clk} {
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
set_case_analysis 0 [get_ports test_en_i]

# Reason: the reset inputs are asserted asynchronously and released through an esk_rst_sync in
# each domain; the raw inputs reach only the asynchronous reset pins of those synchronizers
# (each cluster's hart synchronizer takes the AND of the fabric and the cluster reset), where
# no clocked check applies. The synchronized resets are timed as recovery and removal once
# they are buffered, in the layout flow.
set reset_ports [concat [get_ports rst_fabric_ni] [get_ports rst_aon_ni] \
    [esk_port_bits rst_hart_ni]]
set_false_path -from $reset_ports

# ----------------------------------------------------------------------------------------------
# Input and output delays
# ----------------------------------------------------------------------------------------------
proc esk_io_delay {clk ports} {
  global period io_fraction
  set delay [expr {$period($clk) * $io_fraction}]
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay $delay -clock [get_clocks $clk] $port
    } else {
      set_output_delay $delay -clock [get_clocks $clk] $port
    }
  }
}

# Fabric domain: the three AXI ports, and the test and reset inputs (constrained above as well,
# so that every port carries a delay).
esk_io_delay clk_fabric [concat \
    [esk_port_bits imsic_axi_req_i] [esk_port_bits imsic_axi_rsp_o] \
    [esk_port_bits aplic_axi_req_i] [esk_port_bits aplic_axi_rsp_o] \
    [esk_port_bits msi_axi_req_o] [esk_port_bits msi_axi_rsp_i] \
    [get_ports test_en_i] [get_ports rst_fabric_ni]]

# Always-on domain: the Q-channel outputs, the wake requests, the always-on reset.
esk_io_delay clk_aon [concat \
    [get_ports qacceptn_o] [get_ports qdeny_o] [get_ports qactive_o] \
    [esk_port_bits wake_req_o] [get_ports rst_aon_ni]]

# Asynchronous inputs: the wired sources irq_i (sampled by always-on and fabric synchronizers),
# qreqn_i and wake_ack_i. They have no clock relationship, so there is no external delay to
# budget: the delay is 0 against the always-on clock, and the path into each synchronizer is
# bounded like any crossing (one receiving-clock period, the maximum delays above). The
# arrival time within that window is part of the synchronizer latency.
foreach port [concat [esk_port_bits irq_i] [get_ports qreqn_i] [esk_port_bits wake_ack_i]] {
  set_input_delay 0 -clock [get_clocks clk_aon] $port
}

# Hart domain: every hart port against its cluster's clock (hart h is in cluster
# h / harts_per_cluster). Packed per-hart buses carry hart h in bit h; the buses of unpacked
# per-hart arrays (the CSR payloads and the guest lines) are flattened with hart 0 in the most
# significant slice.
foreach name {hart_csr_req_valid_i hart_csr_req_ready_o hart_csr_rsp_valid_o
              hart_csr_rsp_ready_i hart_meip_o hart_seip_o hart_sgeip_o} {
  foreach port [esk_port_bits $name] {
    set h [esk_bit_index $port]
    esk_io_delay clk_hart_[expr {$h / $harts_per_cluster}] [list $port]
  }
}
foreach name {hart_csr_req_i hart_csr_rsp_o hart_geip_o} {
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
