[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top freq_share_step ajr_pkg.sv ajr_freq_share.sv freq_share_step.sv
prep -top freq_share_step

[files]
rtl/ajr_pkg.sv
rtl/ajr_freq_share.sv
formal/freq_share_step.sv
