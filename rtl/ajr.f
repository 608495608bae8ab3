rtl/ajr_pkg.sv
rtl/macro/fakeram7_128x64.sv
rtl/ajr_ram_1rw.sv
rtl/ajr_reset_sync.sv
rtl/ajr_csr.sv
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
rtl/ajr_lane_mgr_commit.sv
rtl/ajr_lane_mgr_repair.sv
rtl/ajr_lane_mgr.sv
rtl/ajr_deskew_lane.sv
rtl/ajr_deskew.sv
rtl/ajr_xbar.sv
rtl/ajr_eye_hist.sv
rtl/ajr_top.sv
