// Step contract of the design's add-compare-select step, seen from any window
// base. The lemma proves it from the window and offset contracts, and the
// block miter takes it as an assumption.
module mlse_acs_step #(
    parameter bit          PROVE    = 1'b1,
    parameter int unsigned BRANCH_W = 12,
    parameter int unsigned METRIC_W = 14
) (
    input  logic [ajr_pkg::NUM_LEVELS-1:0][           METRIC_W-1:0] metric,
    input  logic [           METRIC_W-1:0]                          base,
    input  logic [ajr_pkg::NUM_LEVELS-1:0][           METRIC_W-1:0] metric_out,
    input  logic [ajr_pkg::NUM_LEVELS-1:0][ajr_pkg::NUM_LEVELS-1:0] winner,
    output logic [           METRIC_W-1:0]                          next_base
);

  import ajr_pkg::*;

  localparam logic [METRIC_W-1:0] SPREAD = METRIC_W'((1 << BRANCH_W) - 1);

  logic [NUM_LEVELS-1:0][METRIC_W-1:0] relative;
  logic [METRIC_W-1:0] lowest;
  logic in_window;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      relative[level] = metric[level] - base;
    end
    lowest = relative[0];
    in_window = 1'b1;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (relative[level] < lowest) lowest = relative[level];
      if (relative[level] > SPREAD) in_window = 1'b0;
    end
  end

  assign next_base = base + lowest;

  // Metrics within one branch range above the base give one winner per state
  // and outputs within one branch range above the next base
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    logic one_winner;
    logic kept;

    assign one_winner = winner[level] != '0 && (winner[level] & (winner[level] - 1'b1)) == '0;
    assign kept = METRIC_W'(metric_out[level] - next_base) <= SPREAD;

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
