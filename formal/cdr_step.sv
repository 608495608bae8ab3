// Phase step of the lane clock recovery, for any detector input
module cdr_step #(
    parameter int unsigned P = 16,
    parameter int unsigned SHIFT_CASE = 0
) (
    input logic clk,
    input logic rst_in,

    input logic soft_reset,
    input logic cdr_run,
    input logic signal_detect,
    input logic [3:0] kp_shift,
    input logic [3:0] ki_shift,
    input logic [7:0] lock_thresh,
    input logic pd_valid,
    input ajr_pkg::ajr_pd_pos_t [ajr_pkg::ajr_cfg_small(1, P, 8).K-1:0] pd,
    input logic signed [ajr_pkg::STEP_W-1:0] freq,
    input logic freq_valid,
    input logic signed [ajr_pkg::STEP_W-1:0] common_step,
    input logic signed [ajr_pkg::STEP_W-1:0] transfer
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(1, P, 8);

  // Reset in the first cycle, and at any time after
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && rst_in;

  logic [PI_W-1:0] pi_code;
  logic signed [STEP_W-1:0] step;
  logic signed [INTEG_W-1:0] integrator;
  logic tracking;
  logic cdr_lock;

  ajr_cdr #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_reset   (soft_reset),
      .cdr_run      (cdr_run),
      .signal_detect(signal_detect),
      .kp_shift     (kp_shift),
      .ki_shift     (ki_shift),
      .lock_thresh  (lock_thresh),
      .pd_valid     (pd_valid),
      .pd           (pd),
      .freq         (freq),
      .freq_valid   (freq_valid),
      .common_step  (common_step),
      .transfer     (transfer),
      .pi_code      (pi_code),
      .step         (step),
      .integrator   (integrator),
      .tracking     (tracking),
      .cdr_lock     (cdr_lock)
  );

  // Previous code, valid only when the last beat was out of reset too
  logic [PI_W-1:0] previous;
  logic previous_valid;
  logic signed [PI_W-1:0] move;

  always_ff @(posedge clk) begin
    previous <= pi_code;
    previous_valid <= rst_n;
  end

  assign move = PI_W'(pi_code - previous);

  // The proportional shift of the last step, as the unit takes it from kp_shift a beat after it
  // changes (values from 7 up act as 7, and so does reset). Each task checks the steps of one
  // shift, which keeps the solver off a variable shift. Together the eight tasks check every
  // step, whatever the unit does with kp_shift.
  localparam int unsigned KP_MAX = 7;

  logic [2:0] shift_seen;
  logic [2:0] shift_used;

  always_ff @(posedge clk) begin
    shift_seen <= (!rst_n || 32'(kp_shift) >= KP_MAX) ? 3'(KP_MAX) : kp_shift[2:0];
    shift_used <= shift_seen;
  end

  always_comb begin
    if (rst_n && previous_valid && 32'(shift_used) == SHIFT_CASE) begin
      phase_step : assert (move >= -4 && move <= 4);
    end
  end

endmodule
