dv/top/builds/ajr_top_p32_l1.sv
