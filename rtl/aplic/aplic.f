rtl/aplic/esk_aplic_axi.sv
rtl/aplic/esk_aplic_srccfg.sv
rtl/aplic/esk_aplic_decode.sv
rtl/aplic/esk_aplic_rdval.sv
rtl/aplic/esk_aplic_regs.sv
rtl/aplic/esk_aplic_dom.sv
rtl/aplic/esk_aplic_src.sv
rtl/aplic/esk_aplic_target.sv
rtl/aplic/esk_aplic.sv
