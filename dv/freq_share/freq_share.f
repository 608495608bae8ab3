rtl/ajr_pkg.sv
rtl/ajr_freq_share.sv
dv/freq_share/tb_freq_share.sv
