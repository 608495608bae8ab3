rtl/ajr_pkg.sv
rtl/ajr_ffe.sv
dv/ffe/tb_ffe.sv
