# Proof of the esk_rr_arb properties (its ESK_FORMAL block) for small parameterizations.
[tasks]
n1
n3
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n1: read_slang -U SYNTHESIS -D ESK_FORMAL -G N=1 --top esk_rr_arb_fv esk_first_set.sv esk_rr_arb.sv esk_rr_arb_fv.sv
n3: read_slang -U SYNTHESIS -D ESK_FORMAL -G N=3 --top esk_rr_arb_fv esk_first_set.sv esk_rr_arb.sv esk_rr_arb_fv.sv
n4: read_slang -U SYNTHESIS -D ESK_FORMAL -G N=4 --top esk_rr_arb_fv esk_first_set.sv esk_rr_arb.sv esk_rr_arb_fv.sv
n5: read_slang -U SYNTHESIS -D ESK_FORMAL -G N=5 --top esk_rr_arb_fv esk_first_set.sv esk_rr_arb.sv esk_rr_arb_fv.sv
prep -top esk_rr_arb_fv

[files]
../../rtl/common/esk_first_set.sv
../../rtl/common/esk_rr_arb.sv
esk_rr_arb_fv.sv
