[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top cdr_step ajr_pkg.sv ajr_cdr.sv cdr_step.sv
prep -top cdr_step

[files]
rtl/ajr_pkg.sv
rtl/ajr_cdr.sv
formal/cdr_step.sv
