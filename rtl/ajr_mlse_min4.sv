// Four-way minimum of modulo path metrics by parallel pairwise compares
module ajr_mlse_min4
  import ajr_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The configuration is taken by every unit, and this one needs only the metric width.
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned METRIC_W = 14
) (
    input  logic [NUM_LEVELS-1:0][METRIC_W-1:0] candidate,
    output logic [NUM_LEVELS-1:0]               winner,
    output logic [           1:0]               index,
    output logic [  METRIC_W-1:0]               minimum
);

  // Metrics wrap, so a compare is the sign of the wrapped difference. This is
  // exact while all four candidates lie within half the metric range.
  function automatic logic below(logic [METRIC_W-1:0] left, logic [METRIC_W-1:0] right);
    logic [METRIC_W-1:0] difference;
    difference = left - right;
    return difference[METRIC_W-1];
  endfunction

  logic less_10;
  logic less_20;
  logic less_30;
  logic less_21;
  logic less_31;
  logic less_32;

  assign less_10   = below(candidate[1], candidate[0]);
  assign less_20   = below(candidate[2], candidate[0]);
  assign less_30   = below(candidate[3], candidate[0]);
  assign less_21   = below(candidate[2], candidate[1]);
  assign less_31   = below(candidate[3], candidate[1]);
  assign less_32   = below(candidate[3], candidate[2]);

  // Ties go to the lowest state
  assign winner[0] = !less_10 && !less_20 && !less_30;
  assign winner[1] = less_10 && !less_21 && !less_31;
  assign winner[2] = less_20 && less_21 && !less_32;
  assign winner[3] = less_30 && less_31 && less_32;

  always_comb begin
    minimum = '0;
    for (int i = 0; i < NUM_LEVELS; i++) begin
      minimum = minimum | (candidate[i] & {METRIC_W{winner[i]}});
    end
  end

  assign index = {winner[3] || winner[2], winner[3] || winner[1]};

endmodule
