// One add-compare-select step keeps metrics that lie within one branch range
// of each other within one branch range, and gives every state one winner
module mlse_window_lemma #(
    parameter int unsigned ERR_MAG_W = 6
) (
    input logic [  ajr_pkg::NUM_LEVELS-1:0][2*ERR_MAG_W+1:0] relative,
    input logic [ajr_pkg::NUM_EXPECTED-1:0][2*ERR_MAG_W-1:0] branch
);

  import ajr_pkg::*;

  localparam int unsigned BRANCH_W = 2 * ERR_MAG_W;
  localparam int unsigned METRIC_W = BRANCH_W + 2;

  logic [NUM_LEVELS-1:0][  METRIC_W-1:0] metric_out;
  logic [NUM_LEVELS-1:0][           1:0] previous;
  logic [NUM_LEVELS-1:0][NUM_LEVELS-1:0] winner;
  logic [  METRIC_W-1:0]                 lowest;

  ajr_mlse_acs #(
      .BRANCH_W(BRANCH_W),
      .METRIC_W(METRIC_W)
  ) u_acs (
      .metric_in (relative),
      .branch    (branch),
      .metric_out(metric_out),
      .previous  (previous),
      .winner    (winner)
  );

  mlse_acs_window #(
      .PROVE   (1'b1),
      .BRANCH_W(BRANCH_W),
      .METRIC_W(METRIC_W)
  ) u_window (
      .relative  (relative),
      .metric_out(metric_out),
      .winner    (winner),
      .lowest    (lowest)
  );

endmodule
