# OpenSTA check of one unit module alone (run by syn/synth.sh for every top-level instance): the
# paths from an input port to an output port with no flop between them. make pnr lays each unit
# out alone with half the clock period as input and as output delay on every port
# (syn/esk_aia.sdc), so such a path has no time for logic; the units register their outputs.
# Environment: ESK_LIBS, ESK_NETLIST (the unit's module), ESK_TOP (its name), ESK_SDC. Writes one
# "esk-unit-io <module> <input bus> -> <output bus> <worst slack ps>" line per pair of port
# buses, then "esk-unit-io-count <module> <pairs>" and "esk-unit-io-done".

foreach lib $::env(ESK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ESK_NETLIST)
link_design $::env(ESK_TOP)
read_sdc $::env(ESK_SDC)
set sta_recovery_removal_checks_enabled 0

# Unconstrained paths are searched too, so that a missing delay cannot hide one.
set paths [find_timing_paths -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
    -unconstrained -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint]
array set worst {}
foreach pe $paths {
  regsub {\[[0-9]+\]$} [get_full_name [get_property $pe startpoint]] {} from
  regsub {\[[0-9]+\]$} [get_full_name [$pe pin]] {} to
  set slack [expr {[$pe slack] * 1e12}]
  set key "$from -> $to"
  if {![info exists worst($key)] || $slack < $worst($key)} {
    set worst($key) $slack
  }
}
foreach key [lsort [array names worst]] {
  puts [format "esk-unit-io %s %s %.1f" $::env(ESK_TOP) $key $worst($key)]
}
puts "esk-unit-io-count $::env(ESK_TOP) [array size worst]"
puts "esk-unit-io-done"
