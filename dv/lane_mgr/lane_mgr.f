rtl/ajr_pkg.sv
rtl/ajr_lane_mgr_commit.sv
rtl/ajr_lane_mgr_repair.sv
rtl/ajr_lane_mgr.sv
dv/lane_mgr/tb_lane_mgr.sv
