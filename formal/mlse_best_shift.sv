// Offset contract of the block's final four-way minimum. The lemma asserts it
// for any metrics, and the block miter takes it as an assumption.
module mlse_best_shift #(
    parameter bit          PROVE    = 1'b1,
    parameter int unsigned METRIC_W = 14
) (
    input logic [ajr_pkg::NUM_LEVELS-1:0][METRIC_W-1:0] candidate,
    input logic [ajr_pkg::NUM_LEVELS-1:0]               winner,
    input logic [ajr_pkg::NUM_LEVELS-1:0][METRIC_W-1:0] moved,
    input logic [ajr_pkg::NUM_LEVELS-1:0]               moved_winner,
    input logic [           METRIC_W-1:0]               offset
);

  import ajr_pkg::*;

  logic shifted;

  always_comb begin
    shifted = 1'b1;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (moved[level] != METRIC_W'(candidate[level] + offset)) shifted = 1'b0;
    end
  end

  if (PROVE) begin : g_prove
    always_comb begin
      if (shifted) assert (moved_winner == winner);
    end
  end else begin : g_assume
    always_comb begin
      if (shifted) assume (moved_winner == winner);
    end
  end

endmodule
