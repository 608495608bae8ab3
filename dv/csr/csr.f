rtl/ajr_pkg.sv
rtl/ajr_csr.sv
dv/csr/tb_csr_dut.sv
