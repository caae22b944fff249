# Proof of the esk_credit_cnt properties (its ESK_FORMAL block) for small parameterizations.
[tasks]
max1_init1
max4_init4
max5_init2
max8_init0

[options]
mode prove

[engines]
abc pdr

[script]
max1_init1: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=1 -G InitCredits=1 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
max4_init4: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=4 -G InitCredits=4 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
max5_init2: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=5 -G InitCredits=2 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
max8_init0: read_slang -U SYNTHESIS -D ESK_FORMAL -G MaxCredits=8 -G InitCredits=0 --top esk_credit_cnt_fv esk_credit_cnt.sv esk_credit_cnt_fv.sv
prep -top esk_credit_cnt_fv

[files]
../../rtl/common/esk_credit_cnt.sv
esk_credit_cnt_fv.sv
