[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top lane_mgr_map ajr_pkg.sv ajr_lane_mgr_commit.sv ajr_lane_mgr_repair.sv ajr_lane_mgr.sv lane_mgr_map.sv
prep -top lane_mgr_map

[files]
rtl/ajr_pkg.sv
rtl/ajr_lane_mgr_commit.sv
rtl/ajr_lane_mgr_repair.sv
rtl/ajr_lane_mgr.sv
formal/lane_mgr_map.sv
