// Thin top for the MLSE testbench, one build per parameter set
module ajr_mlse_tb
  import ajr_pkg::*;
#(
    parameter int unsigned P             = 32,
    parameter int unsigned ACS_PER_STAGE = 2,
    parameter int unsigned OVERLAP       = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         soft_reset,
    input  logic                         in_valid,
    input  logic      [P-1:0][ EQ_W-1:0] in_data,
    input  logic                         in_tag,
    input  ajr_bank_t [  1:0]            banks,
    output logic                         out_valid,
    output logic      [P-1:0][SYM_W-1:0] out_data,
    output logic      [ 15:0]            cfg_p,
    output logic      [  7:0]            cfg_acs_per_stage,
    output logic      [  7:0]            cfg_overlap,
    output logic      [  7:0]            cfg_block
);

  function automatic ajr_cfg_t build_cfg();
    ajr_cfg_t cfg;
    cfg = ajr_cfg_small(1, P, 12);
    cfg.ACS_PER_STAGE = ACS_PER_STAGE;
    cfg.MLSE_OVERLAP = OVERLAP;
    return cfg;
  endfunction

  localparam ajr_cfg_t CFG = build_cfg();

  assign cfg_p = 16'(CFG.P);
  assign cfg_acs_per_stage = 8'(CFG.ACS_PER_STAGE);
  assign cfg_overlap = 8'(CFG.MLSE_OVERLAP);
  assign cfg_block = 8'(CFG.MLSE_BLOCK);

  ajr_mlse #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(soft_reset),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_tag    (in_tag),
      .banks     (banks),
      .out_valid (out_valid),
      .out_data  (out_data)
  );

endmodule
