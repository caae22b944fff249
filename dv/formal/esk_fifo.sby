# Proof of the esk_fifo properties (its ESK_FORMAL block) and of esk_fifo_order_chk's ordering
# and no-loss properties for small parameterizations; the cover tasks show that every cover
# point (full, pointer wrap, a followed entry popped behind a full FIFO, a followed entry
# flushed) is reached.
[tasks]
depth1_registered prove
depth1_fall_through prove
depth3_registered prove
depth3_fall_through prove
depth4_registered prove
depth4_fall_through prove
cover_depth3_registered cover
cover_depth4_fall_through cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth1_registered: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=1 -G FallThrough=0 --top esk_fifo_fv esk_fifo.sv esk_fifo_order_chk.sv esk_fifo_fv.sv
depth1_fall_through: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=1 -G FallThrough=1 --top esk_fifo_fv esk_fifo.sv esk_fifo_order_chk.sv esk_fifo_fv.sv
depth3_registered: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=3 -G FallThrough=0 --top esk_fifo_fv esk_fifo.sv esk_fifo_order_chk.sv esk_fifo_fv.sv
depth3_fall_through: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=3 -G FallThrough=1 --top esk_fifo_fv esk_fifo.sv esk_fifo_order_chk.sv esk_fifo_fv.sv
depth4_registered: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=4 -G FallThrough=0 --top esk_fifo_fv esk_fifo.sv esk_fifo_order_chk.sv esk_fifo_fv.sv
depth4_fall_through: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=4 -G FallThrough=1 --top esk_fifo_fv esk_fifo.sv esk_fifo_order_chk.sv esk_fifo_fv.sv
cover_depth3_registered: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=3 -G FallThrough=0 --top esk_fifo_fv esk_fifo.sv esk_fifo_order_chk.sv esk_fifo_fv.sv
cover_depth4_fall_through: read_slang -U SYNTHESIS -D ESK_FORMAL -G Depth=4 -G FallThrough=1 --top esk_fifo_fv esk_fifo.sv esk_fifo_order_chk.sv esk_fifo_fv.sv
prep -top esk_fifo_fv

[files]
../../rtl/common/esk_fifo.sv
esk_fifo_order_chk.sv
esk_fifo_fv.sv
