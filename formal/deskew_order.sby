[options]
mode prove
depth 18

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top deskew_order ajr_pkg.sv ajr_ram_1rw.sv ajr_deskew_lane.sv ajr_deskew.sv deskew_order.sv
prep -top deskew_order

[files]
rtl/ajr_pkg.sv
rtl/ajr_ram_1rw.sv
rtl/ajr_deskew_lane.sv
rtl/ajr_deskew.sv
formal/deskew_order.sv
