-f rtl/pkg/pkg.f
+incdir+dv/model
dv/model/model.vlt
dv/model/esk_model_pkg.sv
dv/model/tb_esk_model.sv
