rtl/ajr_pkg.sv
rtl/ajr_marker_crc.sv
rtl/ajr_marker_header.sv
rtl/ajr_marker_search.sv
rtl/ajr_marker_align.sv
rtl/ajr_marker.sv
dv/marker/tb_marker.sv
