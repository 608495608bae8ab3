// Window contract of one add-compare-select step. The lemma asserts it for
// any metrics, and the block miter takes it as an assumption.
module mlse_acs_window #(
    parameter bit          PROVE    = 1'b1,
    parameter int unsigned BRANCH_W = 12,
    parameter int unsigned METRIC_W = 14
) (
    input  logic [ajr_pkg::NUM_LEVELS-1:0][           METRIC_W-1:0] relative,
    input  logic [ajr_pkg::NUM_LEVELS-1:0][           METRIC_W-1:0] metric_out,
    input  logic [ajr_pkg::NUM_LEVELS-1:0][ajr_pkg::NUM_LEVELS-1:0] winner,
    output logic [           METRIC_W-1:0]                          lowest
);

  import ajr_pkg::*;

  localparam logic [METRIC_W-1:0] SPREAD = METRIC_W'((1 << BRANCH_W) - 1);

  logic in_window;

  // Plain minimum, no wrap
  always_comb begin
    lowest = relative[0];
    in_window = 1'b1;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (relative[level] < lowest) lowest = relative[level];
      if (relative[level] > SPREAD) in_window = 1'b0;
    end
  end

  // Inputs within one branch range above zero give one winner per state and
  // outputs within one branch range above the lowest input
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    logic one_winner;
    logic kept;

    assign one_winner = winner[level] != '0 && (winner[level] & (winner[level] - 1'b1)) == '0;
    assign kept = METRIC_W'(metric_out[level] - lowest) <= SPREAD;

    if (PROVE) begin : g_prove
      always_comb begin
        if (in_window) begin
          assert (one_winner);
          assert (kept);
        end
      end
    end else begin : g_assume
      always_comb begin
        if (in_window) begin
          assume (one_winner);
          assume (kept);
        end
      end
    end
  end

endmodule
