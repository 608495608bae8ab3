rtl/ajr_pkg.sv
rtl/ajr_eye_hist.sv
dv/eye/tb_eye_hist.sv
