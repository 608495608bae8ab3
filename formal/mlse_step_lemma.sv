// The step contract from any base follows from the window contract at base
// zero and the offset contract, which are assumed here and proved on their own
module mlse_step_lemma #(
    parameter int unsigned ERR_MAG_W = 6
) (
    input logic [ajr_pkg::NUM_LEVELS-1:0][2*ERR_MAG_W+1:0] metric,
    input logic [2*ERR_MAG_W+1:0] base,
    input logic [ajr_pkg::NUM_EXPECTED-1:0][2*ERR_MAG_W-1:0] branch
);

  import ajr_pkg::*;

  localparam int unsigned BRANCH_W = 2 * ERR_MAG_W;
  localparam int unsigned METRIC_W = BRANCH_W + 2;

  logic [NUM_LEVELS-1:0][  METRIC_W-1:0] metric_out;
  logic [NUM_LEVELS-1:0][           1:0] previous;
  logic [NUM_LEVELS-1:0][NUM_LEVELS-1:0] winner;
  logic [NUM_LEVELS-1:0][  METRIC_W-1:0] relative;
  logic [NUM_LEVELS-1:0][  METRIC_W-1:0] relative_out;
  logic [NUM_LEVELS-1:0][           1:0] relative_previous;
  logic [NUM_LEVELS-1:0][NUM_LEVELS-1:0] relative_winner;
  logic [  METRIC_W-1:0]                 lowest;
  logic [  METRIC_W-1:0]                 next_base;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      relative[level] = metric[level] - base;
    end
  end

  ajr_mlse_acs #(
      .BRANCH_W(BRANCH_W),
      .METRIC_W(METRIC_W)
  ) u_acs (
      .metric_in (metric),
      .branch    (branch),
      .metric_out(metric_out),
      .previous  (previous),
      .winner    (winner)
  );

  ajr_mlse_acs #(
      .BRANCH_W(BRANCH_W),
      .METRIC_W(METRIC_W)
  ) u_relative_acs (
      .metric_in (relative),
      .branch    (branch),
      .metric_out(relative_out),
      .previous  (relative_previous),
      .winner    (relative_winner)
  );

  mlse_acs_window #(
      .PROVE   (1'b0),
      .BRANCH_W(BRANCH_W),
      .METRIC_W(METRIC_W)
  ) u_window (
      .relative  (relative),
      .metric_out(relative_out),
      .winner    (relative_winner),
      .lowest    (lowest)
  );

  mlse_acs_shift #(
      .PROVE   (1'b0),
      .BRANCH_W(BRANCH_W),
      .METRIC_W(METRIC_W)
  ) u_shift (
      .metric        (relative),
      .branch        (branch),
      .metric_out    (relative_out),
      .previous      (relative_previous),
      .winner        (relative_winner),
      .moved         (metric),
      .moved_branch  (branch),
      .moved_out     (metric_out),
      .moved_previous(previous),
      .moved_winner  (winner),
      .offset        (base)
  );

  mlse_acs_step #(
      .PROVE   (1'b1),
      .BRANCH_W(BRANCH_W),
      .METRIC_W(METRIC_W)
  ) u_step (
      .metric    (metric),
      .base      (base),
      .metric_out(metric_out),
      .winner    (winner),
      .next_base (next_base)
  );

endmodule
