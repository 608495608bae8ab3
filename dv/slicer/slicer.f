rtl/ajr_pkg.sv
rtl/ajr_slicer.sv
dv/slicer/tb_slicer.sv
