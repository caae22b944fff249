`verilator_config
// Line and branch coverage of the design only: the testbench, the reference model and the
// simulator's std package get no point (counting them would only slow the runs). The
// covergroups of dv/coverage keep their bins (user coverage is not affected).
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"
// The state machine coverage modules of dv/coverage/fsm: the lint pass reports the members that
// the simulator generates for each covergroup as unused.
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/fsm/*.sv"
