# Proof of esk_axi_slice_chan at its ports (the properties of esk_axi_slice_chan_fv), for a 1-bit
# and a 4-bit payload; the slice's own single-expression properties (its ESK_FORMAL block) are
# proved alongside.
[tasks]
data1
data4

[options]
mode prove

[engines]
abc pdr

[script]
data1: read_slang -U SYNTHESIS -D ESK_FORMAL -G DataW=1 --top esk_axi_slice_chan_fv esk_axi_slice_chan.sv esk_axi_slice_chan_fv.sv
data4: read_slang -U SYNTHESIS -D ESK_FORMAL -G DataW=4 --top esk_axi_slice_chan_fv esk_axi_slice_chan.sv esk_axi_slice_chan_fv.sv
prep -top esk_axi_slice_chan_fv

[files]
../../rtl/common/esk_axi_slice_chan.sv
esk_axi_slice_chan_fv.sv
