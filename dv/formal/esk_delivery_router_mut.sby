# Equivalence of the delivery router and its copy with the deliberate test bug of the test
# plan's section "Deliberate test bugs" (accept_ext without the external FIFO's ready), in the
# bring-up configuration, as synthesized (SYNTHESIS defined: the simulation-only assertions are
# not part of either copy). The copy is written by mutant.py in the proof's work folder.

[options]
mode prove

[engines]
abc pdr

[script]
exec -expect-return 0 -- python3 mutant.py esk_delivery_router_mut.txt esk_delivery_router_mutant.sv
read_slang -I . --top esk_delivery_router_mut_fv esk_pkg.sv esk_fifo.sv esk_credit_cnt.sv esk_delivery_router.sv esk_delivery_router_mutant.sv esk_delivery_router_mut_fv.sv
prep -top esk_delivery_router_mut_fv

[files]
../../rtl/pkg/esk_pkg.sv
../../rtl/pkg/esk_typedef.svh
../../rtl/pkg/esk_cfg_default.svh
../../rtl/common/esk_fifo.sv
../../rtl/common/esk_credit_cnt.sv
../../rtl/delivery_router/esk_delivery_router.sv
esk_delivery_router_mut_fv.sv
esk_delivery_router_mut.txt
mutant.py
