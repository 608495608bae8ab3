rtl/ajr_pkg.sv
rtl/ajr_cdr.sv
dv/cdr/tb_cdr.sv
