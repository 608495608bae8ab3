-f rtl/ajr.f
dv/builds/ajr_top_p32_l2.sv
