// Reference phase step of frequency sharing, for any lane behaviour
module freq_share_step #(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk,
    input logic rst_in,

    input logic enable,
    input logic [ajr_pkg::PHYS_W-1:0] pref_master,
    input logic [3:0] transfer_shift,
    input logic [NUM_LANES:0] healthy,
    input logic [NUM_LANES:0] tracking,
    input logic signed [NUM_LANES:0][ajr_pkg::INTEG_W-1:0] integrator,
    input logic signed [NUM_LANES:0][ajr_pkg::STEP_W-1:0] step,
    input logic [NUM_LANES:0] watch_armed
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(NUM_LANES, 32, 8);

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && rst_in;

  logic signed [STEP_W-1:0] freq;
  logic freq_valid;
  logic signed [STEP_W-1:0] transfer;
  logic signed [STEP_W-1:0] common_step;
  logic [PHYS_W-1:0] master;
  logic master_valid;
  logic master_change;
  logic [PI_W-1:0] ref_pi_code;

  ajr_freq_share #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .pref_master   (pref_master),
      .transfer_shift(transfer_shift),
      .healthy       (healthy),
      .tracking      (tracking),
      .integrator    (integrator),
      .step          (step),
      .watch_armed   (watch_armed),
      .freq          (freq),
      .freq_valid    (freq_valid),
      .transfer      (transfer),
      .common_step   (common_step),
      .master        (master),
      .master_valid  (master_valid),
      .master_change (master_change),
      .ref_pi_code   (ref_pi_code)
  );

  logic [PI_W-1:0] previous;
  logic previous_valid;
  logic signed [PI_W-1:0] move;

  always_ff @(posedge clk) begin
    previous <= ref_pi_code;
    previous_valid <= rst_n;
  end

  assign move = PI_W'(ref_pi_code - previous);

  always_comb begin
    if (rst_n && previous_valid) begin
      ref_phase_step : assert (move >= -4 && move <= 4);
    end
  end

endmodule
