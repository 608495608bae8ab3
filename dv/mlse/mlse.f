rtl/ajr_pkg.sv
rtl/ajr_mlse_min4.sv
rtl/ajr_mlse_bm.sv
rtl/ajr_mlse_acs.sv
rtl/ajr_mlse_block.sv
rtl/ajr_mlse.sv
dv/mlse/ajr_mlse_tb.sv
