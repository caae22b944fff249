rtl/top/esk_aia_top.sv
