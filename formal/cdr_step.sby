[tasks]
shift0
shift1
shift2
shift3
shift4
shift5
shift6
shift7

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
shift0: read_slang -DSYNTHESIS --top cdr_step -G SHIFT_CASE=0 ajr_pkg.sv ajr_cdr.sv cdr_step.sv
shift1: read_slang -DSYNTHESIS --top cdr_step -G SHIFT_CASE=1 ajr_pkg.sv ajr_cdr.sv cdr_step.sv
shift2: read_slang -DSYNTHESIS --top cdr_step -G SHIFT_CASE=2 ajr_pkg.sv ajr_cdr.sv cdr_step.sv
shift3: read_slang -DSYNTHESIS --top cdr_step -G SHIFT_CASE=3 ajr_pkg.sv ajr_cdr.sv cdr_step.sv
shift4: read_slang -DSYNTHESIS --top cdr_step -G SHIFT_CASE=4 ajr_pkg.sv ajr_cdr.sv cdr_step.sv
shift5: read_slang -DSYNTHESIS --top cdr_step -G SHIFT_CASE=5 ajr_pkg.sv ajr_cdr.sv cdr_step.sv
shift6: read_slang -DSYNTHESIS --top cdr_step -G SHIFT_CASE=6 ajr_pkg.sv ajr_cdr.sv cdr_step.sv
shift7: read_slang -DSYNTHESIS --top cdr_step -G SHIFT_CASE=7 ajr_pkg.sv ajr_cdr.sv cdr_step.sv
prep -top cdr_step

[files]
rtl/ajr_pkg.sv
rtl/ajr_cdr.sv
formal/cdr_step.sv
