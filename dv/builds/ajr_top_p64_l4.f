-f rtl/ajr.f
dv/builds/ajr_top_p64_l4.sv
