-f rtl/ajr.f
dv/builds/ajr_top_p32_l8.sv
