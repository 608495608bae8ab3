// Timing branch: tentative decisions and errors at K positions per beat.
// The first stage computes the equalized value at each position and at the
// CHAIN - 1 symbols before it straight from the front-end samples, with the
// taps of the bank active on entry, in one multiply-add tree per value. The
// second stage runs four decision-feedback paths along each chain, one for
// each level assumed before its oldest symbol, and keeps the path with the
// smallest summed error. Errors are against the expected levels of the same
// bank, and the bank is read only in the cycle in which the beat enters.
module ajr_slicer #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input logic clk,
    // Assertions read rst_n in disable iff, which lint reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic soft_reset,

    input logic                                              in_valid,
    input logic               [CFG.P-1:0][ajr_pkg::FE_W-1:0] in_data,
    input logic                                              active_sel,
    input ajr_pkg::ajr_bank_t [      1:0]                    banks,

    output logic                             pd_valid,
    output logic                             pd_tag,
    output ajr_pkg::ajr_pd_pos_t [CFG.K-1:0] pd
);

  import ajr_pkg::*;

  localparam int unsigned P = CFG.P;
  localparam int unsigned K = CFG.K;
  localparam int unsigned SPACING = P / K;
  localparam int unsigned NUM_TAPS = CFG.NUM_TAPS;
  localparam int unsigned NUM_PRE = CFG.NUM_PRE;
  localparam int unsigned CHAIN = 4;
  localparam int unsigned HIST = NUM_TAPS + CHAIN - 1 - SPACING;
  localparam int unsigned WINDOW = P + HIST;
  localparam int unsigned PROD_W = FE_W + TAP_W;
  localparam int unsigned SUM_W = PROD_W + $clog2(NUM_TAPS) + 1;
  localparam int unsigned THRESH_W = EXP_W + 1;
  localparam int unsigned DIFF_W = EXP_W + 1;
  localparam int unsigned COST_W = 5;
  localparam int unsigned METRIC_W = COST_W + $clog2(CHAIN);
  localparam int unsigned GROUP = 4;
  localparam int unsigned NUM_COPIES = (K + GROUP - 1) / GROUP;

  typedef logic [1:0] level_t;
  typedef logic signed [EQ_W-1:0] value_t;
  typedef logic signed [EXP_W-1:0] expected_t;
  typedef logic signed [THRESH_W-1:0] thresh_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [METRIC_W-1:0] metric_t;

  localparam cost_t COST_MAX = '1;

  // Sample window, history first
  logic [  HIST-1:0][FE_W-1:0] history;
  logic [WINDOW-1:0][FE_W-1:0] window;

  assign window = {in_data, history};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (soft_reset) begin
      history <= '0;
    end else if (in_valid) begin
      history <= in_data[P-1-:HIST];
    end
  end

  // Equalized values and tap signs. Each product is written as its rows, the sample masked by
  // one tap bit, so every value is one flat sum that synthesis builds as a single carry-save
  // tree with one carry chain. A multiplier of its own would recode the samples, and each
  // sample feeds about ten products, so the recoded digits came out of a slow fan-out. The sign
  // bit of every row is inverted and the row taken as unsigned, and the corrections of all
  // rows, the negative weight of the tap's sign row and the rounding go into one constant.
  localparam longint ROW_BIAS = -(longint'(1) << (FE_W - 1)) * ((longint'(1) << TAP_W) - 1) +
      (longint'(1) << (TAP_W - 1));
  localparam longint SUM_BIAS = (longint'(1) << (TAP_FRAC - 1)) + (longint'(NUM_TAPS) - 1) * ROW_BIAS
      - (longint'(1) << (TAP_FRAC + FE_W - 1));

  logic [NUM_TAPS-1:0][TAP_W-1:0] taps;
  value_t [K-1:0][CHAIN-1:0] values;
  logic [K-1:0][MAX_TAPS-1:0] signs;

  for (genvar j = 0; j < NUM_TAPS; j++) begin : g_tap
    assign taps[j] = banks[active_sel].taps[j];
  end

  for (genvar i = 0; i < K; i++) begin : g_position
    localparam int unsigned POS = (i + 1) * SPACING - 1;

    for (genvar c = 0; c < CHAIN; c++) begin : g_chain
      logic [SUM_W-1:0] sum;
      logic signed [SUM_W-TAP_FRAC-1:0] rounded;

      always_comb begin
        sum = SUM_W'(SUM_BIAS);
        for (int j = 0; j < NUM_TAPS; j++) begin
          logic [FE_W-1:0] sample;
          sample = window[POS-c+HIST-j];
          if (j == NUM_PRE) begin
            sum = sum + (SUM_W'({~sample[FE_W-1], sample[FE_W-2:0]}) << TAP_FRAC);
          end else begin
            for (int b = 0; b < TAP_W; b++) begin
              logic [FE_W-1:0] row;
              row = sample & {FE_W{taps[j][b]}};
              if (b == TAP_W - 1) begin
                sum = sum + (SUM_W'({row[FE_W-1], ~row[FE_W-2:0]}) << b);
              end else begin
                sum = sum + (SUM_W'({~row[FE_W-1], row[FE_W-2:0]}) << b);
              end
            end
          end
        end
      end

      assign rounded = (SUM_W - TAP_FRAC)'($signed(sum) >>> TAP_FRAC);

      always_ff @(posedge clk) begin
        if (rounded > $signed((SUM_W - TAP_FRAC)'(2 ** (EQ_W - 1) - 1))) begin
          values[i][c] <= {1'b0, {(EQ_W - 1) {1'b1}}};
        end else if (rounded < -$signed((SUM_W - TAP_FRAC)'(2 ** (EQ_W - 1)))) begin
          values[i][c] <= {1'b1, {(EQ_W - 1) {1'b0}}};
        end else begin
          values[i][c] <= rounded[EQ_W-1:0];
        end
      end
    end

    for (genvar j = 0; j < MAX_TAPS; j++) begin : g_sign
      if (j < NUM_TAPS) begin : g_used
        always_ff @(posedge clk) begin
          signs[i][j] <= window[POS+HIST-j][FE_W-1];
        end
      end else begin : g_unused
        assign signs[i][j] = 1'b0;
      end
    end
  end

  // Bank constants of the entering bank: thresholds as sums of adjacent expected levels, and
  // the expected levels. They depend only on the bank, so they are formed here beside the
  // multiply-add trees and leave the decision stage with register outputs only. Each group of
  // positions gets its own copy to keep the fan-out of every bit low.
  thresh_t [NUM_COPIES-1:0][NUM_LEVELS-1:0][NUM_LEVELS-2:0] thresholds;
  expected_t [NUM_COPIES-1:0][NUM_EXPECTED-1:0] expected;

  for (genvar g = 0; g < NUM_COPIES; g++) begin : g_copy
    always_ff @(posedge clk) begin
      expected[g] <= banks[active_sel].expected;
    end

    for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_thresh_prev
      for (genvar a = 0; a < NUM_LEVELS - 1; a++) begin : g_thresh_level
        always_ff @(posedge clk) begin
          thresholds[g][b][a] <= THRESH_W'($signed(banks[active_sel].expected[4*a+b])) +
              THRESH_W'($signed(banks[active_sel].expected[4*(a+1)+b]));
        end
      end
    end
  end

  logic value_valid;
  logic value_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_valid <= 1'b0;
      value_tag   <= 1'b0;
    end else if (soft_reset) begin
      value_valid <= 1'b0;
      value_tag   <= active_sel;
    end else begin
      value_valid <= in_valid;
      value_tag   <= active_sel;
    end
  end

  function automatic diff_t difference(value_t value, expected_t level);
    return DIFF_W'(value) - DIFF_W'(level);
  endfunction

  function automatic logic signed [ERR_W-1:0] saturate(diff_t value);
    if (value > $signed(DIFF_W'(2 ** (ERR_W - 1) - 1))) begin
      return {1'b0, {(ERR_W - 1) {1'b1}}};
    end else if (value < -$signed(DIFF_W'(2 ** (ERR_W - 1)))) begin
      return {1'b1, {(ERR_W - 1) {1'b0}}};
    end else begin
      return value[ERR_W-1:0];
    end
  endfunction

  function automatic cost_t limit(diff_t value);
    diff_t magnitude;
    magnitude = value < 0 ? -value : value;
    return magnitude > DIFF_W'(COST_MAX) ? COST_MAX : magnitude[COST_W-1:0];
  endfunction

  // Decision stage
  ajr_pd_pos_t [K-1:0] decided;

  for (genvar i = 0; i < K; i++) begin : g_decide
    localparam int unsigned COPY = i / GROUP;

    level_t [CHAIN-1:0][NUM_LEVELS-1:0] candidate;
    logic signed [1:0][NUM_LEVELS-1:0][ERR_W-1:0] error;
    cost_t [CHAIN-1:0][NUM_LEVELS-1:0] cost;
    level_t [NUM_LEVELS-1:0][CHAIN-1:0] path;
    cost_t [NUM_LEVELS-1:0][CHAIN-1:0] path_cost;
    logic signed [NUM_LEVELS-1:0][ERR_W-1:0] path_err;
    logic signed [NUM_LEVELS-1:0][ERR_W-1:0] path_err_prev;
    metric_t [NUM_LEVELS-1:0] metric;
    logic [NUM_LEVELS-1:0] best;

    // Decision, error and cost of every symbol for every previous level. The differences to
    // all four levels are formed beside the threshold compares, and the decision only selects.
    for (genvar c = 0; c < CHAIN; c++) begin : g_symbol
      for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_prev
        logic  [NUM_LEVELS-2:0] above;
        diff_t [NUM_LEVELS-1:0] diff;
        cost_t [NUM_LEVELS-1:0] level_cost;

        for (genvar a = 0; a < NUM_LEVELS - 1; a++) begin : g_compare
          assign above[a] = (THRESH_W'(values[i][c]) <<< 1) > thresholds[COPY][b][a];
        end

        for (genvar a = 0; a < NUM_LEVELS; a++) begin : g_level
          assign diff[a] = difference(values[i][c], expected[COPY][4*a+b]);
          assign level_cost[a] = limit(diff[a]);
        end

        // Disordered levels are allowed, so the passed thresholds are counted
        assign candidate[c][b] = level_t'(above[0]) + level_t'(above[1]) + level_t'(above[2]);
        assign cost[c][b] = level_cost[candidate[c][b]];

        // Only the position's symbol and the one before it leave with their errors
        if (c < 2) begin : g_error
          logic signed [NUM_LEVELS-1:0][ERR_W-1:0] level_err;

          for (genvar a = 0; a < NUM_LEVELS; a++) begin : g_saturate
            assign level_err[a] = saturate(diff[a]);
          end

          assign error[c][b] = level_err[candidate[c][b]];
        end
      end
    end

    // One decision-feedback path for each level assumed before the oldest symbol
    for (genvar h = 0; h < NUM_LEVELS; h++) begin : g_path
      for (genvar c = 0; c < CHAIN; c++) begin : g_step
        level_t prior;

        if (c == CHAIN - 1) begin : g_oldest
          assign prior = level_t'(h);
        end else begin : g_later
          assign prior = g_step[c+1].decision;
        end

        level_t decision;

        assign decision = candidate[c][prior];
        assign path[h][c] = decision;
        assign path_cost[h][c] = cost[c][prior];
      end

      assign path_err[h] = error[0][path[h][1]];
      assign path_err_prev[h] = error[1][path[h][2]];

      always_comb begin
        metric[h] = '0;
        for (int c = 0; c < CHAIN; c++) begin
          metric[h] = metric[h] + METRIC_W'(path_cost[h][c]);
        end
      end
    end

    // Path with the smallest summed error, the lowest assumed level on a tie. All pairs are
    // compared at once instead of in a chain of running minima.
    always_comb begin
      for (int h = 0; h < NUM_LEVELS; h++) begin
        best[h] = 1'b1;
        for (int j = 0; j < NUM_LEVELS; j++) begin
          if (j < h && metric[j] <= metric[h]) begin
            best[h] = 1'b0;
          end
          if (j > h && metric[j] < metric[h]) begin
            best[h] = 1'b0;
          end
        end
      end
    end

    always_comb begin
      decided[i] = '0;
      for (int h = 0; h < NUM_LEVELS; h++) begin
        if (best[h]) begin
          decided[i].level = decided[i].level | path[h][0];
          decided[i].level_prev = decided[i].level_prev | path[h][1];
          decided[i].err = decided[i].err | path_err[h];
          decided[i].err_prev = decided[i].err_prev | path_err_prev[h];
        end
      end
      decided[i].value  = values[i][0];
      decided[i].x_sign = signs[i];
    end
  end

  always_ff @(posedge clk) begin
    pd <= decided;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_valid <= 1'b0;
      pd_tag   <= 1'b0;
    end else if (soft_reset) begin
      pd_valid <= 1'b0;
      pd_tag   <= value_tag;
    end else begin
      pd_valid <= value_valid;
      pd_tag   <= value_tag;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (P % K == 0 && SPACING <= NUM_TAPS + CHAIN - 2)
    else $error("phase-detector spacing out of range");
  end

  property p_tag_travels;
    @(posedge clk) disable iff (!rst_n)
    in_valid && !soft_reset ##1 !soft_reset |=> pd_valid && pd_tag == $past(
        active_sel, 2
    );
  endproperty
  a_tag_travels :
  assert property (p_tag_travels);

  property p_valid_has_source;
    @(posedge clk) disable iff (!rst_n) pd_valid |-> $past(
        in_valid, 2
    );
  endproperty
  a_valid_has_source :
  assert property (p_valid_has_source);

  property p_decision_bank;
    @(posedge clk) disable iff (!rst_n) value_valid |-> value_tag == $past(
        active_sel
    );
  endproperty
  a_decision_bank :
  assert property (p_decision_bank);

  property p_soft_reset_clears;
    @(posedge clk) disable iff (!rst_n) soft_reset |=> !value_valid ##1 !pd_valid;
  endproperty
  a_soft_reset_clears :
  assert property (p_soft_reset_clears);

  for (genvar i = 0; i < K; i++) begin : g_check
    a_one_best_path :
    assert property (@(posedge clk) disable iff (!rst_n) value_valid |-> $onehot(g_decide[i].best));
  end
`endif

endmodule
