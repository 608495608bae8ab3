rtl/ajr_pkg.sv
rtl/ajr_health.sv
dv/health/tb_health.sv
