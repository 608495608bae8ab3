// Sign-sign LMS gradients of one beat: per tap and per slicer level, registered
module ajr_adapt_lms #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned GRAD_W = $clog2(CFG.K + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                             tap_use,
    input logic                             level_use,
    input ajr_pkg::ajr_pd_pos_t [CFG.K-1:0] pd,

    output logic                                              tap_grad_valid,
    output logic signed [  ajr_pkg::MAX_TAPS-1:0][GRAD_W-1:0] tap_grad,
    output logic                                              level_grad_valid,
    output logic signed [ajr_pkg::NUM_LEVELS-1:0][GRAD_W-1:0] level_grad
);

  import ajr_pkg::*;

  localparam int unsigned K = CFG.K;

  // Error signs: -1, 0 or +1. An unpacked array keeps each element signed.
  logic signed [1:0] err_sign[K];

  for (genvar k = 0; k < K; k++) begin : g_err_sign
    assign err_sign[k] = (pd[k].err == '0) ? 2'sd0 : (pd[k].err[ERR_W-1] ? -2'sd1 : 2'sd1);
  end

  // Tap gradients: sum over positions of sgn(err) * sgn(x), x_sign set for a negative sample
  logic signed [MAX_TAPS-1:0][GRAD_W-1:0] tap_sum;

  always_comb begin
    for (int j = 0; j < MAX_TAPS; j++) begin
      tap_sum[j] = '0;
      for (int k = 0; k < K; k++) begin
        if (pd[k].x_sign[j]) begin
          tap_sum[j] = tap_sum[j] - GRAD_W'(err_sign[k]);
        end else begin
          tap_sum[j] = tap_sum[j] + GRAD_W'(err_sign[k]);
        end
      end
    end
  end

  // Level gradients: sum of sgn(err) over the positions decided on each level
  logic signed [NUM_LEVELS-1:0][GRAD_W-1:0] level_sum;

  always_comb begin
    for (int a = 0; a < NUM_LEVELS; a++) begin
      level_sum[a] = '0;
      for (int k = 0; k < K; k++) begin
        if (32'(pd[k].level) == a) begin
          level_sum[a] = level_sum[a] + GRAD_W'(err_sign[k]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_grad_valid   <= 1'b0;
      level_grad_valid <= 1'b0;
    end else begin
      tap_grad_valid   <= tap_use;
      level_grad_valid <= level_use;
    end
  end

  always_ff @(posedge clk) begin
    tap_grad   <= tap_sum;
    level_grad <= level_sum;
  end

endmodule
