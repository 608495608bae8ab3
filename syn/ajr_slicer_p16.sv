// Timing branch at P = 16 with 8 taps, laid out alone
module ajr_slicer_p16 #(
    localparam ajr_pkg::ajr_cfg_t CFG = ajr_pkg::ajr_cfg_small(1, 16, 8)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                                                           in_valid,
    input logic               [            CFG.P-1:0][ajr_pkg::ADC_W-1:0] in_data,
    input logic               [            CFG.P-1:0]                     in_sign,
    input logic               [  ajr_pkg::GAIN_W-1:0]                     scale_factor,
    input logic signed        [ajr_pkg::OFFSET_W-1:0]                     scale_offset,
    input logic                                                           active_sel,
    input ajr_pkg::ajr_bank_t [                  1:0]                     banks,

    output logic                             pd_valid,
    output logic                             pd_tag,
    output ajr_pkg::ajr_pd_pos_t [CFG.K-1:0] pd
);

  ajr_slicer #(
      .CFG(CFG)
  ) u_slicer (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .in_sign     (in_sign),
      .scale_factor(scale_factor),
      .scale_offset(scale_offset),
      .active_sel  (active_sel),
      .banks       (banks),
      .pd_valid    (pd_valid),
      .pd_tag      (pd_tag),
      .pd          (pd)
  );

endmodule
