rtl/macro/fakeram7_128x64.sv
rtl/ajr_ram_1rw.sv
rtl/ajr_reset_sync.sv
dv/wrappers/tb_wrappers.sv
