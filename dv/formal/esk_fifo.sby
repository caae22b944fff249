# Proof of the esk_fifo properties (its ESK_FORMAL block) for small parameterizations.
[tasks]
depth1_registered
depth1_fall_through
depth3_registered
depth3_fall_through
depth4_registered
depth4_fall_through

[options]
mode prove

[engines]
abc pdr

[script]
depth1_registered: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=1 -G FallThrough=0 --top esk_fifo_fv esk_fifo.sv esk_fifo_fv.sv
depth1_fall_through: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=1 -G FallThrough=1 --top esk_fifo_fv esk_fifo.sv esk_fifo_fv.sv
depth3_registered: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=3 -G FallThrough=0 --top esk_fifo_fv esk_fifo.sv esk_fifo_fv.sv
depth3_fall_through: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=3 -G FallThrough=1 --top esk_fifo_fv esk_fifo.sv esk_fifo_fv.sv
depth4_registered: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=4 -G FallThrough=0 --top esk_fifo_fv esk_fifo.sv esk_fifo_fv.sv
depth4_fall_through: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=4 -G FallThrough=1 --top esk_fifo_fv esk_fifo.sv esk_fifo_fv.sv
prep -top esk_fifo_fv

[files]
../../rtl/common/esk_fifo.sv
esk_fifo_fv.sv
