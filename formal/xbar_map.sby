[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top xbar_map ajr_pkg.sv ajr_xbar.sv xbar_map.sv
prep -top xbar_map

[files]
rtl/ajr_pkg.sv
rtl/ajr_xbar.sv
formal/xbar_map.sv
