rtl/common/esk_first_set.sv
rtl/common/esk_sync.sv
rtl/common/esk_rst_sync.sv
rtl/common/esk_rst_req_sync.sv
rtl/common/esk_clk_gate.sv
rtl/common/esk_ram_sp.sv
rtl/common/esk_fifo.sv
rtl/common/esk_rr_arb.sv
rtl/common/esk_credit_cnt.sv
rtl/common/esk_cdc_req_rsp_src.sv
rtl/common/esk_cdc_req_rsp_dst.sv
rtl/common/esk_cdc_req_rsp.sv
rtl/common/esk_axi_handshake_chk.sv
rtl/common/esk_axi_slice_chan.sv
rtl/common/esk_axi_slice.sv
