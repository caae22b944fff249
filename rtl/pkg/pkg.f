+incdir+rtl/pkg
rtl/pkg/esk_pkg.sv
