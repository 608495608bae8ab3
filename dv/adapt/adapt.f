rtl/ajr_pkg.sv
rtl/ajr_adapt_lms.sv
rtl/ajr_adapt.sv
dv/adapt/tb_adapt.sv
