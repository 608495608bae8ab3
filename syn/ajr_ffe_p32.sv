// FFE at the size of the small builds (P = 32, 8 taps), laid out alone
module ajr_ffe_p32 #(
    localparam ajr_pkg::ajr_cfg_t CFG = ajr_pkg::ajr_cfg_small(1, 32, 8)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                                              in_valid,
    input logic               [CFG.P-1:0][ajr_pkg::FE_W-1:0] in_data,
    input logic                                              active_sel,
    input ajr_pkg::ajr_bank_t [      1:0]                    banks,

    output logic                                out_valid,
    output logic [CFG.P-1:0][ajr_pkg::EQ_W-1:0] out_data,
    output logic                                out_tag
);

  ajr_ffe #(
      .CFG(CFG)
  ) u_ffe (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(soft_reset),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .active_sel(active_sel),
      .banks     (banks),
      .out_valid (out_valid),
      .out_data  (out_data),
      .out_tag   (out_tag)
  );

endmodule
