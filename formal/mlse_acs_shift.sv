// Offset contract of a pair of add-compare-select steps with the same branch
// metrics. The lemma asserts it for any metrics, and the block miter takes it
// as an assumption.
module mlse_acs_shift #(
    parameter bit          PROVE    = 1'b1,
    parameter int unsigned BRANCH_W = 12,
    parameter int unsigned METRIC_W = 14
) (
    input logic [  ajr_pkg::NUM_LEVELS-1:0][           METRIC_W-1:0] metric,
    input logic [ajr_pkg::NUM_EXPECTED-1:0][           BRANCH_W-1:0] branch,
    input logic [  ajr_pkg::NUM_LEVELS-1:0][           METRIC_W-1:0] metric_out,
    input logic [  ajr_pkg::NUM_LEVELS-1:0][                    1:0] previous,
    input logic [  ajr_pkg::NUM_LEVELS-1:0][ajr_pkg::NUM_LEVELS-1:0] winner,

    input logic [  ajr_pkg::NUM_LEVELS-1:0][           METRIC_W-1:0] moved,
    input logic [ajr_pkg::NUM_EXPECTED-1:0][           BRANCH_W-1:0] moved_branch,
    input logic [  ajr_pkg::NUM_LEVELS-1:0][           METRIC_W-1:0] moved_out,
    input logic [  ajr_pkg::NUM_LEVELS-1:0][                    1:0] moved_previous,
    input logic [  ajr_pkg::NUM_LEVELS-1:0][ajr_pkg::NUM_LEVELS-1:0] moved_winner,

    input logic [METRIC_W-1:0] offset
);

  import ajr_pkg::*;

  logic shifted;

  always_comb begin
    shifted = moved_branch == branch;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (moved[level] != METRIC_W'(metric[level] + offset)) shifted = 1'b0;
    end
  end

  // Metrics moved by a common offset give the same winners, and a state with
  // one winner moves its output by the same offset
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    logic one_winner;
    logic same_choice;
    logic out_moved;

    assign one_winner = winner[level] != '0 && (winner[level] & (winner[level] - 1'b1)) == '0;
    assign same_choice = moved_winner[level] == winner[level] &&
        moved_previous[level] == previous[level];
    assign out_moved = moved_out[level] == METRIC_W'(metric_out[level] + offset);

    if (PROVE) begin : g_prove
      always_comb begin
        if (shifted) begin
          assert (same_choice);
          if (one_winner) assert (out_moved);
        end
      end
    end else begin : g_assume
      always_comb begin
        if (shifted) begin
          assume (same_choice);
          if (one_winner) assume (out_moved);
        end
      end
    end
  end

endmodule
