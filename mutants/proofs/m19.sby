# Equivalence of mutant m19 with the design, for mutants/run.sh. The block
# tasks are miters of the design's MLSE block and the mutated copy's, and they
# assume the step contracts that the other three tasks prove. The shipped
# tasks check the block at its shipped size in four ranges of stages, each
# taking the stage before its range from the task before. The runner leaves
# them out, because together they take about six minutes.
[tasks]
window default
shift default
step default
block miter default
block_pair miter default
shipped1 miter
shipped2 miter
shipped3 miter
shipped4 miter

[options]
mode prove
depth 1

[engines]
window: smtbmc bitwuzla
shift: smtbmc yices
step: smtbmc bitwuzla
miter: smtbmc yices

[script]
window: read_slang -DSYNTHESIS --top mlse_window_lemma ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv mlse_acs_window.sv mlse_window_lemma.sv
window: prep -top mlse_window_lemma
shift: read_slang -DSYNTHESIS --top mlse_shift_lemma ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv mlse_acs_shift.sv mlse_best_shift.sv mlse_shift_lemma.sv
shift: prep -top mlse_shift_lemma
step: read_slang -DSYNTHESIS --top mlse_step_lemma ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv mlse_acs_window.sv mlse_acs_shift.sv mlse_acs_step.sv mlse_step_lemma.sv
step: prep -top mlse_step_lemma
block: read_slang -DSYNTHESIS --top mlse_offset_cfg -G BLOCK=4 -G OVERLAP=2 -G PER_STAGE=1 --libmap moved.map ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv ajr_mlse_bm.sv ajr_mlse_block.sv mlse_acs_shift.sv mlse_best_shift.sv mlse_acs_step.sv mlse_offset.sv mlse_offset_cfg.sv
block_pair: read_slang -DSYNTHESIS --top mlse_offset_cfg -G BLOCK=4 -G OVERLAP=2 -G PER_STAGE=2 --libmap moved.map ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv ajr_mlse_bm.sv ajr_mlse_block.sv mlse_acs_shift.sv mlse_best_shift.sv mlse_acs_step.sv mlse_offset.sv mlse_offset_cfg.sv
shipped1: read_slang -DSYNTHESIS --top mlse_offset_cfg -G CHECK_FROM=0 -G CHECK_TO=8 --libmap moved.map ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv ajr_mlse_bm.sv ajr_mlse_block.sv mlse_acs_shift.sv mlse_best_shift.sv mlse_acs_step.sv mlse_offset.sv mlse_offset_cfg.sv
shipped2: read_slang -DSYNTHESIS --top mlse_offset_cfg -G CHECK_FROM=9 -G CHECK_TO=16 --libmap moved.map ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv ajr_mlse_bm.sv ajr_mlse_block.sv mlse_acs_shift.sv mlse_best_shift.sv mlse_acs_step.sv mlse_offset.sv mlse_offset_cfg.sv
shipped3: read_slang -DSYNTHESIS --top mlse_offset_cfg -G CHECK_FROM=17 -G CHECK_TO=24 --libmap moved.map ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv ajr_mlse_bm.sv ajr_mlse_block.sv mlse_acs_shift.sv mlse_best_shift.sv mlse_acs_step.sv mlse_offset.sv mlse_offset_cfg.sv
shipped4: read_slang -DSYNTHESIS --top mlse_offset_cfg -G CHECK_FROM=25 -G CHECK_TO=32 --libmap moved.map ajr_pkg.sv ajr_mlse_min4.sv ajr_mlse_acs.sv ajr_mlse_bm.sv ajr_mlse_block.sv mlse_acs_shift.sv mlse_best_shift.sv mlse_acs_step.sv mlse_offset.sv mlse_offset_cfg.sv
miter: prep -top mlse_offset
# The copies power up with the same sample lines and branch registers, as the
# miter assumes, so their identical registers are merged into one
miter: opt_merge -share_all
miter: opt_clean

[files]
@GOLD@/rtl/ajr_pkg.sv
@GOLD@/rtl/ajr_mlse_min4.sv
@GOLD@/rtl/ajr_mlse_acs.sv
@GOLD@/rtl/ajr_mlse_bm.sv
@GOLD@/rtl/ajr_mlse_block.sv
moved/ajr_mlse_block.sv @GATE@/rtl/ajr_mlse_block.sv
@GOLD@/formal/mlse_acs_window.sv
@GOLD@/formal/mlse_acs_shift.sv
@GOLD@/formal/mlse_best_shift.sv
@GOLD@/formal/mlse_acs_step.sv
@GOLD@/formal/mlse_window_lemma.sv
@GOLD@/formal/mlse_shift_lemma.sv
@GOLD@/formal/mlse_step_lemma.sv
@GOLD@/formal/mlse_offset.sv
@GOLD@/formal/mlse_offset_cfg.sv

[file moved.map]
library moved moved/ajr_mlse_block.sv;
