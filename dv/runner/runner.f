dv/runner/tb_runner.sv
