// A common offset on the four metrics of an add-compare-select step, or on the
// four candidates of the final minimum, changes no winner
module mlse_shift_lemma #(
    parameter int unsigned ERR_MAG_W = 6
) (
    input logic [ajr_pkg::NUM_LEVELS-1:0][2*ERR_MAG_W+1:0] metric,
    input logic [ajr_pkg::NUM_EXPECTED-1:0][2*ERR_MAG_W-1:0] branch,
    input logic [2*ERR_MAG_W+1:0] offset
);

  import ajr_pkg::*;

  localparam int unsigned BRANCH_W = 2 * ERR_MAG_W;
  localparam int unsigned METRIC_W = BRANCH_W + 2;

  logic [NUM_LEVELS-1:0][  METRIC_W-1:0] moved;
  logic [NUM_LEVELS-1:0][  METRIC_W-1:0] metric_out;
  logic [NUM_LEVELS-1:0][           1:0] previous;
  logic [NUM_LEVELS-1:0][NUM_LEVELS-1:0] winner;
  logic [NUM_LEVELS-1:0][  METRIC_W-1:0] moved_out;
  logic [NUM_LEVELS-1:0][           1:0] moved_previous;
  logic [NUM_LEVELS-1:0][NUM_LEVELS-1:0] moved_winner;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      moved[level] = metric[level] + offset;
    end
  end

  // Step pair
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
  ) u_moved_acs (
      .metric_in (moved),
      .branch    (branch),
      .metric_out(moved_out),
      .previous  (moved_previous),
      .winner    (moved_winner)
  );

  mlse_acs_shift #(
      .PROVE   (1'b1),
      .BRANCH_W(BRANCH_W),
      .METRIC_W(METRIC_W)
  ) u_shift (
      .metric        (metric),
      .branch        (branch),
      .metric_out    (metric_out),
      .previous      (previous),
      .winner        (winner),
      .moved         (moved),
      .moved_branch  (branch),
      .moved_out     (moved_out),
      .moved_previous(moved_previous),
      .moved_winner  (moved_winner),
      .offset        (offset)
  );

  // Final minimum pair
  logic [NUM_LEVELS-1:0] best_winner;
  logic [NUM_LEVELS-1:0] moved_best_winner;
  logic [           1:0] best;
  logic [           1:0] moved_best;
  logic [  METRIC_W-1:0] best_metric;
  logic [  METRIC_W-1:0] moved_best_metric;

  ajr_mlse_min4 #(
      .METRIC_W(METRIC_W)
  ) u_best (
      .candidate(metric),
      .winner   (best_winner),
      .index    (best),
      .minimum  (best_metric)
  );

  ajr_mlse_min4 #(
      .METRIC_W(METRIC_W)
  ) u_moved_best (
      .candidate(moved),
      .winner   (moved_best_winner),
      .index    (moved_best),
      .minimum  (moved_best_metric)
  );

  mlse_best_shift #(
      .PROVE   (1'b1),
      .METRIC_W(METRIC_W)
  ) u_best_shift (
      .candidate   (metric),
      .winner      (best_winner),
      .moved       (moved),
      .moved_winner(moved_best_winner),
      .offset      (offset)
  );

endmodule
