# OpenSTA setup timing of a synthesized netlist at the slow corner (run by syn/synth.sh).
# Environment: ESK_LIBS (Liberty files of the corner and the macros), ESK_NETLIST, ESK_TOP,
# ESK_SDC. Writes to standard output: the constraint checks, one "esk-wns <clock> <ps> <TNS ps>
# <failing endpoints>" line per clock, every input-to-output path and their count
# ("esk-io-to-io"), area, cells, flops and macros in total and per unit ("esk-total-area",
# "esk-unit-area"), the 20 worst setup paths over all clocks, the five worst
# register-to-register paths of each clock, and "esk-sta-done" at the end. Wire loads are not
# modelled before placement: gate delays and pin loads only, so the figures are optimistic for
# long nets and pessimistic for unbuffered high-fanout nets.

foreach lib $::env(ESK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ESK_NETLIST)
link_design $::env(ESK_TOP)
read_sdc $::env(ESK_SDC)

# Before placement the reset nets are unbuffered and drive every flop: time data pins only.
# Recovery and removal are checked after reset buffering, in the layout flow.
set sta_recovery_removal_checks_enabled 0

puts "esk-section: check_setup"
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -no_input_delay \
    -loops -generated_clocks
puts "esk-section-end: check_setup"

# Worst setup slack, total negative slack and failing endpoints per capture clock.
foreach clk [get_clocks *] {
  set name [get_name $clk]
  set ends [find_timing_paths -path_delay max -to $clk -group_path_count 100000 \
      -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
  if {[llength $ends] == 0} {
    puts "esk-wns $name none 0 0"
    continue
  }
  set wns [expr {[[lindex $ends 0] slack] * 1e12}]
  set tns 0.0
  set failing 0
  foreach pe $ends {
    set s [expr {[$pe slack] * 1e12}]
    if {$s < 0} {
      set tns [expr {$tns + $s}]
      incr failing
    }
  }
  puts [format "esk-wns %s %.1f %.1f %d" $name $wns $tns $failing]
}

# Input ports whose paths end at flops of another clock than the one of their input delay, per
# port bus and capture clock. Expected only for the asynchronous inputs; for any other port it
# means a wrong clock in the SDC or an input that crosses without a synchronizer. One search:
# the worst path from any input to each endpoint; a crossing path is a maximum-delay path.
array set io_cross {}
foreach pe [find_timing_paths -path_delay max -from [all_inputs -no_clocks] \
    -group_path_count 10000000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
  if {[$pe is_path_delay]} {
    set start [get_full_name [get_property $pe startpoint]]
    regsub {\[[0-9]+\]$} $start {} bus
    set key "$bus [get_name [$pe target_clk]]"
    lappend io_cross($key) $start
  }
}
foreach key [lsort [array names io_cross]] {
  puts "esk-io-crossing $key [llength [lsort -unique $io_cross($key)]] bits"
}

# Paths from an input port to an output port with no flop between them. The AXI register slices
# and the hart-port crossings register every port, so there must be none; the search includes
# unconstrained paths so that a missing delay cannot hide one. One line per path found and a
# count line; syn/synth.sh fails the configuration when the count is not zero.
set io_io [find_timing_paths -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
    -unconstrained -group_path_count 10000 -endpoint_path_count 1 -unique_paths_to_endpoint]
foreach pe $io_io {
  puts [format "esk-io-to-io-path %s -> %s" [get_full_name [get_property $pe startpoint]] \
      [get_full_name [$pe pin]]]
}
puts "esk-io-to-io [llength $io_io]"

# Area, cell count and flop count, in total and per unit (the top-level instance a cell belongs
# to; cells of the top level itself count as "top"). Area in square
# micrometres from the Liberty cell areas, macros included.
array set unit_area {}
array set unit_cells {}
array set unit_flops {}
array set unit_macros {}
# The unit of a cell or pin: the first component of its name, up to the hierarchy divider (the
# units stay separate modules) or the "." of a flattened name.
proc esk_unit_of {name} {
  if {[regexp {^([^/.]+)[/.]} $name -> unit]} {
    return $unit
  }
  return top
}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    # A unit's module instance: its cells are counted one by one.
    continue
  }
  set unit [esk_unit_of [get_full_name $inst]]
  set area [get_property [get_property $inst liberty_cell] area]
  if {![info exists unit_area($unit)]} {
    set unit_area($unit) 0.0
    set unit_cells($unit) 0
    set unit_flops($unit) 0
    set unit_macros($unit) 0
  }
  set unit_area($unit) [expr {$unit_area($unit) + $area}]
  incr unit_cells($unit)
  if {[string match fakeram* [get_property $inst ref_name]]} {
    incr unit_macros($unit)
  }
}
foreach inst [all_registers -cells -edge_triggered] {
  set unit [esk_unit_of [get_full_name $inst]]
  if {![string match fakeram* [get_property $inst ref_name]]} {
    incr unit_flops($unit)
  }
}
set total_area 0.0
set total_cells 0
set total_flops 0
set total_macros 0
foreach unit [lsort [array names unit_area]] {
  puts [format "esk-unit-area %s %.1f %d %d %d" $unit $unit_area($unit) $unit_cells($unit) \
      $unit_flops($unit) $unit_macros($unit)]
  set total_area [expr {$total_area + $unit_area($unit)}]
  incr total_cells $unit_cells($unit)
  incr total_flops $unit_flops($unit)
  incr total_macros $unit_macros($unit)
}
puts [format "esk-total-area %.1f %d %d %d" $total_area $total_cells $total_flops $total_macros]

# Worst setup slack per unit: the endpoints (register data pins) of each top-level instance.
array set unit_pins {}
foreach pin [all_registers -data_pins] {
  lappend unit_pins([esk_unit_of [get_full_name $pin]]) $pin
}
foreach unit [lsort [array names unit_pins]] {
  set ends [find_timing_paths -path_delay max -to $unit_pins($unit) -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] > 0} {
    set pe [lindex $ends 0]
    puts [format "esk-unit-wns %s %.1f %s" $unit [expr {[$pe slack] * 1e12}] \
        [get_full_name [$pe pin]]]
  }
}

puts "esk-section: worst paths"
# report_checks sets the report fields that report_path_ends uses (fanout and net names). It
# runs before find_timing_paths: a later search frees the path ends found earlier.
report_checks -path_delay max -fields {fanout net} -format full > /dev/null
set worst [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -sort_by_slack]
set worst [lrange [lsort -command {apply {{a b} {
  expr {[$a slack] < [$b slack] ? -1 : ([$a slack] > [$b slack] ? 1 : 0)}
}}} $worst] 0 19]
sta::report_path_ends $worst
puts "esk-section-end: worst paths"

# The worst register-to-register paths inside each clock domain (IO budgets excluded), five per
# clock, each to a different endpoint.
puts "esk-section: worst internal paths"
foreach clk [get_clocks *] {
  set regs [all_registers -clock $clk]
  if {[llength $regs] == 0} {
    continue
  }
  set ends [find_timing_paths -path_delay max -from $regs \
      -to [all_registers -clock $clk -data_pins] -group_path_count 5 -endpoint_path_count 1 \
      -unique_paths_to_endpoint -sort_by_slack]
  sta::report_path_ends [lrange $ends 0 4]
}
puts "esk-section-end: worst internal paths"
puts "esk-sta-done"
