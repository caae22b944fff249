# Proof of the esk_credit_cnt properties (its ESK_FORMAL block) and of credit conservation
# against a receiver model (the harness) for small parameterizations; the cover task shows the
# harness's cover points (every credit at the receiver, a take and a give in one cycle) reached.
[tasks]
max1_init1 prove
max4_init4 prove
max5_init2 prove
max8_init0 prove
cover_max4_init4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
max1_init1: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=1 -G InitCredits=1 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
max4_init4: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=4 -G InitCredits=4 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
max5_init2: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=5 -G InitCredits=2 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
cover_max4_init4: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=4 -G InitCredits=4 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
max8_init0: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=8 -G InitCredits=0 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
prep -top esk_credit_cnt_fv

[files]
../../rtl/common/esk_credit_cnt.sv
esk_credit_cnt_fv.sv
