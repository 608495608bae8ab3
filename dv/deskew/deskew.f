rtl/ajr_pkg.sv
rtl/macro/fakeram7_128x64.sv
rtl/ajr_ram_1rw.sv
rtl/ajr_deskew_lane.sv
rtl/ajr_deskew.sv
dv/deskew/tb_deskew.sv
