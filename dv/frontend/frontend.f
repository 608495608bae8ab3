rtl/ajr_pkg.sv
rtl/ajr_frontend.sv
dv/frontend/tb_frontend.sv
