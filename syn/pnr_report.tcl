# make pnr: run by the flow after its final report (POST_FINAL_REPORT_TCL), on the routed design
# with the extracted parasitics. Writes $REPORTS_DIR/esk_pnr.rpt for syn/pnr_check.sh:
#   esk-nets <nets to route> <routed nets>: signal and clock nets with two or more terminals,
#     and those of them that have a routed wire;
#   esk-slack <corner> <clock> <setup|hold> <slack ps|none> <failing endpoints> <startpoint>
#     <endpoint>: per corner of CORNERS and per clock, the worst slack of the paths the clock
#     captures (recovery and removal included; none when it captures no path), the number of
#     endpoints with negative slack, and the worst path's start and end;
#   esk-port-hold <corner> <from-inputs|to-outputs> <slack ps|none> <failing endpoints>
#     <startpoint> <endpoint>: per corner, the worst hold slack of the paths that start at an
#     input port and of those that end at an output port (the minimum port delays of
#     syn/esk_aia.sdc), with the failing endpoint count;
#   esk-report-done at the end.

# The worst of a list of timing paths as the list {<slack ps> <startpoint> <endpoint>}, or
# {none - -} for an empty list. Slack is printed to 0.1 ps: a slack above -0.05 ps prints as 0.0 and is
# not counted as failing (OpenSTA reports a path that borrows time at a latch, here a clock
# gate's enable latch, with a slack of zero up to rounding).
proc esk_worst_path {paths} {
  set worst none
  set start -
  set end -
  foreach pe $paths {
    set slack [expr {[$pe slack] * 1e12}]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
      set start [get_full_name [get_property $pe startpoint]]
      set end [get_full_name [$pe pin]]
    }
  }
  if {$worst ne "none"} {
    set worst [format %.1f [expr {$worst > -0.05 && $worst < 0.0 ? 0.0 : $worst}]]
  }
  return [list $worst $start $end]
}

set out [open $::env(REPORTS_DIR)/esk_pnr.rpt w]
set to_route 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr to_route
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $out "esk-nets $to_route $routed"
puts $out "esk-recovery-removal $::sta_recovery_removal_checks_enabled"

foreach corner $::env(CORNERS) {
  foreach clk [all_clocks] {
    foreach {check delay} {setup max hold min} {
      lassign [esk_worst_path [find_timing_paths -path_delay $delay -corner $corner -to $clk \
          -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]] worst start end
      set failing [llength [find_timing_paths -path_delay $delay -corner $corner -to $clk \
          -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint \
          -slack_max -0.05e-12]]
      puts $out "esk-slack $corner [get_name $clk] $check $worst $failing $start $end"
    }
  }
}
# Port hold: paths from the input ports (clocks excepted) and paths to the output ports.
foreach corner $::env(CORNERS) {
  foreach {kind args} [list from-inputs [list -from [all_inputs -no_clocks]] \
      to-outputs [list -to [all_outputs]]] {
    set paths [find_timing_paths -path_delay min -corner $corner {*}$args \
        -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint \
        -sort_by_slack]
    set failing 0
    foreach pe $paths {
      if {[$pe slack] * 1e12 <= -0.05} {
        incr failing
      }
    }
    lassign [esk_worst_path $paths] worst start end
    puts $out "esk-port-hold $corner $kind $worst $failing $start $end"
  }
}
puts $out "esk-report-done"
close $out
