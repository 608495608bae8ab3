rtl/ajr_pkg.sv
rtl/macro/fakeram7_128x64.sv
rtl/ajr_ram_1rw.sv
rtl/ajr_marker_crc.sv
rtl/ajr_marker_header.sv
rtl/ajr_marker_search.sv
rtl/ajr_marker_align.sv
rtl/ajr_marker.sv
rtl/ajr_deskew_lane.sv
rtl/ajr_deskew.sv
rtl/ajr_xbar.sv
dv/bond/tb_bond.sv
