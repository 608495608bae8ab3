// One add-compare-select step of the four-state trellis
module ajr_mlse_acs
  import ajr_pkg::*;
#(
    parameter ajr_pkg::ajr_cfg_t CFG      = ajr_pkg::AJR_CFG_DEFAULT,
    parameter int unsigned       BRANCH_W = 12,
    parameter int unsigned       METRIC_W = 14
) (
    input  logic [  NUM_LEVELS-1:0][  METRIC_W-1:0] metric_in,
    input  logic [NUM_EXPECTED-1:0][  BRANCH_W-1:0] branch,
    output logic [  NUM_LEVELS-1:0][  METRIC_W-1:0] metric_out,
    output logic [  NUM_LEVELS-1:0][           1:0] previous,
    output logic [  NUM_LEVELS-1:0][NUM_LEVELS-1:0] winner
);

  // State is the previous symbol's level, so every state follows every state
  for (genvar current = 0; current < NUM_LEVELS; current++) begin : g_state
    logic [NUM_LEVELS-1:0][METRIC_W-1:0] candidate;

    always_comb begin
      for (int last = 0; last < NUM_LEVELS; last++) begin
        candidate[last] = metric_in[last] + METRIC_W'(branch[NUM_LEVELS*current+last]);
      end
    end

    ajr_mlse_min4 #(
        .CFG     (CFG),
        .METRIC_W(METRIC_W)
    ) u_min (
        .candidate(candidate),
        .winner   (winner[current]),
        .index    (previous[current]),
        .minimum  (metric_out[current])
    );
  end

endmodule
