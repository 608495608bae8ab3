rtl/ajr_pkg.sv
rtl/ajr_frontend.sv
rtl/ajr_ffe.sv
rtl/ajr_slicer.sv
rtl/ajr_adapt_lms.sv
rtl/ajr_adapt.sv
rtl/ajr_mlse_bm.sv
rtl/ajr_mlse_min4.sv
rtl/ajr_mlse_acs.sv
rtl/ajr_mlse_block.sv
rtl/ajr_mlse.sv
rtl/ajr_cdr.sv
rtl/ajr_health.sv
rtl/ajr_phase_watch.sv
rtl/ajr_marker_crc.sv
rtl/ajr_marker_header.sv
rtl/ajr_marker_search.sv
rtl/ajr_marker_align.sv
rtl/ajr_marker.sv
rtl/ajr_lane.sv
rtl/ajr_freq_share.sv
dv/lane/tb_lane_dut.sv
