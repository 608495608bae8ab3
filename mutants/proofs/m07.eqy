# Equivalence of mutant m07 with the design, for mutants/run.sh
[gold]
read_slang -DSYNTHESIS --top ajr_lane_mgr @GOLD@/rtl/ajr_pkg.sv @GOLD@/rtl/ajr_lane_mgr_commit.sv @GOLD@/rtl/ajr_lane_mgr_repair.sv @GOLD@/rtl/ajr_lane_mgr.sv
prep -top ajr_lane_mgr
async2sync

[gate]
read_slang -DSYNTHESIS --top ajr_lane_mgr @GATE@/rtl/ajr_pkg.sv @GATE@/rtl/ajr_lane_mgr_commit.sv @GATE@/rtl/ajr_lane_mgr_repair.sv @GATE@/rtl/ajr_lane_mgr.sv
prep -top ajr_lane_mgr
async2sync

[match *]
gold-nomatch in_reset

[collect *]
group *

[strategy sat]
use sat
depth 4
