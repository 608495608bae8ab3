rtl/ajr_pkg.sv
rtl/ajr_phase_watch.sv
dv/health/tb_phase_watch.sv
