// Sixteen branch metrics of one sample against its own bank
module ajr_mlse_bm
  import ajr_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The configuration is taken by every unit, and this one needs only fixed widths.
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned ERR_MAG_W = 6
) (
    input  logic signed [        EQ_W-1:0]                              sample,
    input  logic                                                        tag,
    input  logic signed [             1:0][NUM_EXPECTED-1:0][EXP_W-1:0] expected,
    output logic        [NUM_EXPECTED-1:0][ 2*ERR_MAG_W-1:0]            metric
);

  localparam int unsigned DIFF_W = EXP_W + 1;
  localparam logic [DIFF_W-1:0] ERR_MAX = DIFF_W'((1 << ERR_MAG_W) - 1);

  logic signed [NUM_EXPECTED-1:0][   DIFF_W-1:0] difference;
  logic        [NUM_EXPECTED-1:0][   DIFF_W-1:0] magnitude;
  logic        [NUM_EXPECTED-1:0][ERR_MAG_W-1:0] error;

  always_comb begin
    for (int i = 0; i < NUM_EXPECTED; i++) begin
      difference[i] = DIFF_W'(sample) - DIFF_W'($signed(expected[tag][i]));
      magnitude[i] = difference[i][DIFF_W-1] ? -difference[i] : difference[i];
      error[i] = (magnitude[i] > ERR_MAX) ? ERR_MAX[ERR_MAG_W-1:0] : magnitude[i][ERR_MAG_W-1:0];
      metric[i] = error[i] * error[i];
    end
  end

endmodule
