rtl/ajr_pkg.sv
rtl/ajr_csr.sv
dv/csr/tb_mutant_csr_lanes.sv
