rtl/ajr_pkg.sv
rtl/ajr_frontend.sv
rtl/ajr_slicer.sv
rtl/ajr_adapt_lms.sv
rtl/ajr_adapt.sv
rtl/ajr_cdr.sv
dv/timing/tb_timing_dut.sv
