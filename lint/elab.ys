# Checks of `make elab`, run by lint/elab.sh after read_slang has read the whole design for one
# configuration with esk_aia_top as the top. read_slang elaborates and flattens the hierarchy;
# every cell keeps its source location in the src attribute.
#
# Fails on:
# - a latch cell anywhere but in the clock-gate technology wrapper esk_clk_gate (the only
#   intended latch; its cells have their source in esk_clk_gate.sv, one module per file);
# - a combinational loop (read_slang turns an always_comb that does not assign a variable on
#   every path into a loop through that variable, so this also catches such a latch);
# - a wire with two or more drivers, a used wire with no driver;
# - a wire with an initial value (the layout flow drops it, nothing may rely on it).
# read_slang ties the never-assigned bits of a variable or output port to the constant x, so
# those are not undriven wires here: make lint catches them (Verilator UNDRIVEN, slang
# unassigned-variable and undriven-port).

hierarchy -check -top esk_aia_top
proc

select -set esk_coarse_latches t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u
select -set esk_fine_latches t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_* %u %u
select -set esk_latches @esk_coarse_latches @esk_fine_latches %u
select -set esk_gate_latches @esk_latches a:src=*/esk_clk_gate.sv:* %i
select -set esk_other_latches @esk_latches @esk_gate_latches %d
log elab-count: latch cells in esk_clk_gate (intended):
select -count @esk_gate_latches
log elab-count: latch cells elsewhere (must be none):
select -count @esk_other_latches
log elab-latches: source of each latch cell elsewhere:
dump @esk_other_latches
log elab-latches-end
select -assert-none @esk_other_latches

flatten
opt_clean
stat
log elab-check: combinational loops, multiple drivers, undriven wires, initial values:
check -assert -noinit
log elab: all checks passed
