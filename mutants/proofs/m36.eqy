# Equivalence of mutant m36 with the design, for mutants/run.sh
[gold]
read_slang -DSYNTHESIS --top ajr_freq_share @GOLD@/rtl/ajr_pkg.sv @GOLD@/rtl/ajr_freq_share.sv
prep -top ajr_freq_share
async2sync

[gate]
read_slang -DSYNTHESIS --top ajr_freq_share @GATE@/rtl/ajr_pkg.sv @GATE@/rtl/ajr_freq_share.sv
prep -top ajr_freq_share
async2sync

[match *]
gold-nomatch lowest

[collect *]
group *

[strategy sat]
use sat
depth 4
