rtl/ajr_pkg.sv
rtl/ajr_top.sv
