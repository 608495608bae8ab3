// Timing branch: tentative decisions and errors at K positions per beat.
// The branch takes the ADC word beside the front end and corrects every sample exactly as the
// front end does, so the next stage equalizes the chains of CHAIN values from registers and
// each value is the FFE's output for its symbol. The decision stage runs four decision-feedback
// paths along each chain and keeps the path with the smallest summed error, with the levels of
// one of three pulse models (the target, and the target as it is seen about a quarter UI early
// and late). Every position decides with the model chosen from the recent beats, and FIT_K
// positions also run the other two, whose fits make that choice.
module ajr_slicer #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input logic clk,
    // Assertions read rst_n in disable iff, which lint reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic soft_reset,

    input logic                                                           in_valid,
    input logic               [            CFG.P-1:0][ajr_pkg::ADC_W-1:0] in_data,
    input logic               [            CFG.P-1:0]                     in_sign,
    input logic               [  ajr_pkg::GAIN_W-1:0]                     scale_factor,
    input logic signed        [ajr_pkg::OFFSET_W-1:0]                     scale_offset,
    input logic                                                           active_sel,
    input ajr_pkg::ajr_bank_t [                  1:0]                     banks,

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
  localparam int unsigned THRESH_W = EXP_W + 1;
  localparam int unsigned DIFF_W = EXP_W + 1;
  localparam int unsigned COST_W = 5;
  localparam int unsigned METRIC_W = COST_W + $clog2(CHAIN);

  // Pulse models of the decisions: the target itself, and the target as it is seen about a
  // quarter UI early (MODEL_SHARE of the main cursor moved onto the post-cursor) and a quarter
  // UI late (the same share taken off the post-cursor). Sixteenths of a level.
  localparam int unsigned NUM_MODELS = 3;
  localparam int unsigned MODEL_NOMINAL = 0;
  localparam int unsigned MODEL_EARLY = 1;
  localparam int unsigned MODEL_LATE = 2;
  localparam int MODEL_SHARE = 3;
  localparam int unsigned MODEL_W = $clog2(NUM_MODELS);

  // Positions that run all three models, one every FIT_SPACING from position 0
  localparam int unsigned FIT_K = K < 8 ? K : 8;
  localparam int unsigned FIT_SPACING = K / FIT_K;
  localparam int unsigned FIT_W = METRIC_W + $clog2(FIT_K);

  // Input stage: the front end's recoding of the gain into radix-4 digits and its bias
  localparam int unsigned GAIN_DIGITS = GAIN_W / 2 + 1;
  localparam int unsigned BIAS_W = OFFSET_W + GAIN_W + 2;
  localparam int unsigned SCALED_W = BIAS_W + 1;
  localparam int unsigned PART_W = ADC_W + 2;

  // Values stage: the FFE's sum of products, rounded to whole LSBs
  localparam int unsigned PROD_W = FE_W + TAP_W;
  localparam int unsigned ACC_W = PROD_W + 4;
  localparam int unsigned SAMPLE_COPIES = 4;

  typedef logic [1:0] level_t;
  typedef logic signed [FE_W-1:0] sample_t;
  typedef logic signed [EQ_W-1:0] value_t;
  typedef logic signed [EXP_W-1:0] expected_t;
  typedef logic signed [THRESH_W-1:0] thresh_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [COST_W:0] pair_t;
  typedef logic [MODEL_W-1:0] model_t;
  typedef logic [FIT_W-1:0] fit_t;

  typedef struct packed {
    logic [GAIN_DIGITS-1:0] one;
    logic [GAIN_DIGITS-1:0] two;
    logic [GAIN_DIGITS-1:0] neg;
  } gain_digits_t;

  localparam cost_t COST_MAX = '1;

  function automatic gain_digits_t recode_gain(logic [GAIN_W-1:0] value);
    logic [GAIN_W+1:0] bits;
    logic high;
    logic middle;
    logic low;
    gain_digits_t result;
    bits = {2'b00, value};
    for (int d = 0; d < GAIN_DIGITS; d++) begin
      high = bits[2*d+1];
      middle = bits[2*d];
      low = (d == 0) ? 1'b0 : bits[2*d-1];
      result.one[d] = middle ^ low;
      result.two[d] = (high && !middle && !low) || (!high && middle && low);
      result.neg[d] = high && !(middle && low);
    end
    return result;
  endfunction

  function automatic logic signed [BIAS_W-1:0] inversion_ones(logic [GAIN_DIGITS-1:0] neg);
    logic signed [BIAS_W-1:0] ones;
    ones = '0;
    for (int d = 0; d < GAIN_DIGITS; d++) begin
      ones[2*d] = neg[d];
    end
    return ones;
  endfunction

  // Bank stage, two cycles ahead of the word. The bank is registered as it is read, so the
  // model levels are formed from registers.
  logic signed [NUM_TAPS-1:0][TAP_W-1:0] bank_taps;
  expected_t [NUM_EXPECTED-1:0] bank_expected;
  logic signed [NUM_LEVELS-1:0][LEVEL_W-1:0] bank_levels;
  logic bank_tag;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_TAPS; j++) begin
      bank_taps[j] <= banks[active_sel].taps[j];
    end
    bank_expected <= banks[active_sel].expected;
    bank_levels <= banks[active_sel].levels;
    bank_tag <= active_sel;
  end

  // Scale stage, one cycle ahead of the word: the taps, the levels of every model, and the
  // digits and bias of the beat's gain and offset. It runs in every cycle, in reset too, so the
  // first beat after reset has its own.
  logic signed [NUM_TAPS-1:0][TAP_W-1:0] entry_taps;
  expected_t [NUM_MODELS-1:0][NUM_EXPECTED-1:0] entry_expected;
  logic entry_tag;
  gain_digits_t gain_digits;
  logic signed [BIAS_W-1:0] gain_bias;
  gain_digits_t next_gain_digits;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_TAPS; j++) begin
      entry_taps[j] <= bank_taps[j];
    end
    entry_tag <= bank_tag;
  end

  assign next_gain_digits = recode_gain(scale_factor);

  always_ff @(posedge clk) begin
    gain_digits <= next_gain_digits;
    gain_bias <= BIAS_W'(1 << (GAIN_FRAC - 1)) - BIAS_W'(scale_offset) * $signed(
        BIAS_W'({1'b0, scale_factor})
    ) + inversion_ones(
        next_gain_digits.neg
    );
  end

  // Expected levels of every model, from the bank's own, so they follow α and the levels
  function automatic expected_t shifted_level(expected_t nominal, logic signed [LEVEL_W:0] shift);
    logic signed [EXP_W+1:0] sum;
    sum = (EXP_W + 2)'(nominal) - (EXP_W + 2)'((MODEL_SHARE * int'(shift) + 8) >>> 4);
    if (sum > $signed((EXP_W + 2)'(2 ** (EXP_W - 1) - 1))) begin
      return {1'b0, {(EXP_W - 1) {1'b1}}};
    end else if (sum < -$signed((EXP_W + 2)'(2 ** (EXP_W - 1)))) begin
      return {1'b1, {(EXP_W - 1) {1'b0}}};
    end else begin
      return sum[EXP_W-1:0];
    end
  endfunction

  for (genvar a = 0; a < NUM_LEVELS; a++) begin : g_model_level
    for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_model_prev
      logic signed [LEVEL_W:0] level;
      logic signed [LEVEL_W:0] level_prev;

      assign level = (LEVEL_W + 1)'($signed(bank_levels[a]));
      assign level_prev = (LEVEL_W + 1)'($signed(bank_levels[b]));

      always_ff @(posedge clk) begin
        entry_expected[MODEL_NOMINAL][4*a+b] <= bank_expected[4*a+b];
        entry_expected[MODEL_EARLY][4*a+b] <= shifted_level(
            bank_expected[4*a+b], level - level_prev
        );
        entry_expected[MODEL_LATE][4*a+b] <= shifted_level(bank_expected[4*a+b], level_prev);
      end
    end
  end

  // Input stage, beside the front end's: every sample corrected to the front end's value
  logic entering;
  sample_t [P-1:0] corrected;
  sample_t [SAMPLE_COPIES-1:0][P-1:0] samples;
  expected_t [NUM_MODELS-1:0][NUM_EXPECTED-1:0] samples_expected;
  thresh_t [NUM_MODELS-1:0][NUM_LEVELS-1:0][NUM_LEVELS-2:0] samples_thresholds;
  logic samples_valid;
  logic samples_tag;

  assign entering = in_valid && !soft_reset;

  for (genvar k = 0; k < P; k++) begin : g_sample
    logic signed [PART_W-1:0] sample;
    // An unpacked array keeps each part signed
    logic signed [PART_W-1:0] part[GAIN_DIGITS];
    logic signed [SCALED_W-1:0] scaled;
    logic signed [SCALED_W-GAIN_FRAC-1:0] rounded;

    assign sample = PART_W'($signed(in_data[k]));

    always_comb begin
      scaled = SCALED_W'(gain_bias);
      for (int d = 0; d < GAIN_DIGITS; d++) begin
        if (gain_digits.one[d]) begin
          part[d] = sample;
        end else if (gain_digits.two[d]) begin
          part[d] = sample <<< 1;
        end else begin
          part[d] = '0;
        end
        if (gain_digits.neg[d]) begin
          part[d] = ~part[d];
        end
        scaled = scaled + (SCALED_W'(part[d]) <<< (2 * d));
      end
    end

    assign rounded = (SCALED_W - GAIN_FRAC)'(scaled >>> GAIN_FRAC);

    always_comb begin
      if (rounded > $signed((SCALED_W - GAIN_FRAC)'(2 ** (FE_W - 1) - 1))) begin
        corrected[k] = {1'b0, {(FE_W - 1) {1'b1}}};
      end else if (rounded < -$signed((SCALED_W - GAIN_FRAC)'(2 ** (FE_W - 1)))) begin
        corrected[k] = {1'b1, {(FE_W - 1) {1'b0}}};
      end else begin
        corrected[k] = rounded[FE_W-1:0];
      end
    end
  end

  // Each sample feeds the products of about ten values, and synthesis recodes it once for all of
  // them, so every value of a chain reads its own copy. With two copies the recoding's fan-out
  // left the values stage 257 ps short of the clock before repair, and with four 123 ps.
  for (genvar s = 0; s < SAMPLE_COPIES; s++) begin : g_sample_copy
    (* keep *)
    always_ff @(posedge clk) begin
      samples[s] <= corrected;
    end
  end

  always_ff @(posedge clk) begin
    samples_expected <= entry_expected;
  end

  for (genvar m = 0; m < NUM_MODELS; m++) begin : g_thresh_model
    for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_thresh_prev
      for (genvar a = 0; a < NUM_LEVELS - 1; a++) begin : g_thresh_level
        always_ff @(posedge clk) begin
          samples_thresholds[m][b][a] <= THRESH_W'($signed(entry_expected[m][4*a+b])) +
              THRESH_W'($signed(entry_expected[m][4*(a+1)+b]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_valid <= 1'b0;
      samples_tag   <= 1'b0;
    end else begin
      samples_valid <= entering;
      samples_tag   <= entry_tag;
    end
  end

  // Values stage. A value's sample at window index below HIST belongs to the last valid beat
  // and keeps the gain and offset it was corrected with. Every position has its own copy of the
  // taps, because synthesis recodes each tap once for all the products that read it, and one
  // register drove the recoding of every value of the beat.
  sample_t [SAMPLE_COPIES-1:0][HIST-1:0] history;
  sample_t [SAMPLE_COPIES-1:0][WINDOW-1:0] window;
  logic signed [K-1:0][NUM_TAPS-1:0][TAP_W-1:0] position_taps;
  value_t [K-1:0][CHAIN-1:0] value_next;

  for (genvar s = 0; s < SAMPLE_COPIES; s++) begin : g_history
    assign window[s] = {samples[s], history[s]};

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        history[s] <= '0;
      end else if (soft_reset) begin
        history[s] <= '0;
      end else if (samples_valid) begin
        history[s] <= samples[s][P-1-:HIST];
      end
    end
  end

  for (genvar i = 0; i < K; i++) begin : g_position
    localparam int unsigned POS = (i + 1) * SPACING - 1;

    (* keep *)
    always_ff @(posedge clk) begin
      position_taps[i] <= entry_taps;
    end

    for (genvar c = 0; c < CHAIN; c++) begin : g_chain
      localparam int unsigned COPY = c * SAMPLE_COPIES / CHAIN;

      logic signed [ACC_W-1:0] sum;
      logic signed [ACC_W-TAP_FRAC-1:0] rounded;

      always_comb begin
        sum = ACC_W'(1 << (TAP_FRAC - 1));
        for (int j = 0; j < NUM_TAPS; j++) begin
          if (j == NUM_PRE) begin
            sum = sum + (ACC_W'($signed(window[COPY][POS-c+HIST-j])) <<< TAP_FRAC);
          end else begin
            sum = sum + ACC_W'($signed(PROD_W'($signed(window[COPY][POS-c+HIST-j])) *
                                       PROD_W'($signed(position_taps[i][j]))));
          end
        end
      end

      assign rounded = (ACC_W - TAP_FRAC)'(sum >>> TAP_FRAC);

      always_comb begin
        if (rounded > $signed((ACC_W - TAP_FRAC)'(2 ** (EQ_W - 1) - 1))) begin
          value_next[i][c] = {1'b0, {(EQ_W - 1) {1'b1}}};
        end else if (rounded < -$signed((ACC_W - TAP_FRAC)'(2 ** (EQ_W - 1)))) begin
          value_next[i][c] = {1'b1, {(EQ_W - 1) {1'b0}}};
        end else begin
          value_next[i][c] = rounded[EQ_W-1:0];
        end
      end
    end
  end

  // The signs of the front end's samples arrive in this cycle
  value_t [K-1:0][CHAIN-1:0] values;
  logic [K-1:0][MAX_TAPS-1:0] signs;
  logic [HIST-1:0] sign_history;
  logic [WINDOW-1:0] sign_window;

  assign sign_window = {in_sign, sign_history};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_history <= '0;
    end else if (soft_reset) begin
      sign_history <= '0;
    end else if (samples_valid) begin
      sign_history <= in_sign[P-1-:HIST];
    end
  end

  always_ff @(posedge clk) begin
    values <= value_next;
  end

  for (genvar i = 0; i < K; i++) begin : g_sign
    localparam int unsigned POS = (i + 1) * SPACING - 1;

    for (genvar j = 0; j < MAX_TAPS; j++) begin : g_tap
      if (j < NUM_TAPS) begin : g_used
        always_ff @(posedge clk) begin
          signs[i][j] <= sign_window[POS+HIST-j];
        end
      end else begin : g_unused
        assign signs[i][j] = 1'b0;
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
      value_tag   <= samples_tag;
    end else begin
      value_valid <= samples_valid;
      value_tag   <= samples_tag;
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

  // Decision stage. Every position decides with the chosen model, whose levels and thresholds
  // the values stage loads with the choice that holds in the decision cycle. A position that
  // fits all three models decides each chain with each of them and keeps the chosen model's
  // paths. The errors are always taken against the target's levels, so only the decisions
  // differ between the models.
  model_t choice;
  model_t choice_next;
  model_t model_sel;
  ajr_pd_pos_t [K-1:0] decided;
  metric_t [NUM_MODELS-1:0][FIT_K-1:0] position_fit;

  for (genvar i = 0; i < K; i++) begin : g_decide
    localparam bit FITS = i % FIT_SPACING == 0;
    localparam int unsigned MODELS_HERE = FITS ? NUM_MODELS : 1;

    value_t [MODELS_HERE-1:0][NUM_LEVELS-1:0][CHAIN-1:0] copy;
    thresh_t [MODELS_HERE-1:0][NUM_LEVELS-1:0][NUM_LEVELS-2:0] thresholds;
    expected_t [MODELS_HERE-1:0][NUM_EXPECTED-1:0] expected;
    expected_t [NUM_EXPECTED-1:0] target;

    // Value copies, one for each model run here and previous level. A single register drove
    // about a hundred compares and subtracters through one small inverter. The keep stops
    // synthesis from joining the equal copies, here and on the constants below.
    for (genvar m = 0; m < MODELS_HERE; m++) begin : g_copy_model
      for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_copy_prev
        (* keep *)
        always_ff @(posedge clk) begin
          copy[m][b] <= value_next[i];
        end
      end
    end

    if (FITS) begin : g_all_models
      (* keep *)
      always_ff @(posedge clk) begin
        expected   <= samples_expected;
        thresholds <= samples_thresholds;
      end

      assign target = expected[MODEL_NOMINAL];
    end else begin : g_chosen_model
      // Each position reads its own copy of the choice, for the fan-out
      model_t load_sel;

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_sel <= model_t'(MODEL_NOMINAL);
        end else begin
          load_sel <= choice_next;
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        case (load_sel)
          model_t'(MODEL_EARLY): begin
            expected[0]   <= samples_expected[MODEL_EARLY];
            thresholds[0] <= samples_thresholds[MODEL_EARLY];
          end
          model_t'(MODEL_LATE): begin
            expected[0]   <= samples_expected[MODEL_LATE];
            thresholds[0] <= samples_thresholds[MODEL_LATE];
          end
          default: begin
            expected[0]   <= samples_expected[MODEL_NOMINAL];
            thresholds[0] <= samples_thresholds[MODEL_NOMINAL];
          end
        endcase
        target <= samples_expected[MODEL_NOMINAL];
      end
    end

    logic signed [1:0][NUM_LEVELS-1:0][NUM_LEVELS-1:0][ERR_W-1:0] level_err;
    logic [MODELS_HERE-1:0][NUM_LEVELS-1:0] model_best;
    level_t [MODELS_HERE-1:0][NUM_LEVELS-1:0] model_level;
    level_t [MODELS_HERE-1:0][NUM_LEVELS-1:0] model_level_prev;
    logic signed [MODELS_HERE-1:0][NUM_LEVELS-1:0][ERR_W-1:0] model_err;
    logic signed [MODELS_HERE-1:0][NUM_LEVELS-1:0][ERR_W-1:0] model_err_prev;

    // Errors against the target's levels of the position's symbol and the one before it, for
    // every previous level
    for (genvar c = 0; c < 2; c++) begin : g_error
      for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_prev
        for (genvar a = 0; a < NUM_LEVELS; a++) begin : g_level
          assign level_err[c][b][a] = saturate(difference(copy[0][b][c], target[4*a+b]));
        end
      end
    end

    for (genvar m = 0; m < MODELS_HERE; m++) begin : g_model
      level_t [CHAIN-1:0][NUM_LEVELS-1:0] candidate;
      logic signed [1:0][NUM_LEVELS-1:0][ERR_W-1:0] error;
      cost_t [CHAIN-1:0][NUM_LEVELS-1:0] cost;
      level_t [NUM_LEVELS-1:0][CHAIN-1:0] path;
      logic signed [NUM_LEVELS-1:0][ERR_W-1:0] path_err;
      logic signed [NUM_LEVELS-1:0][ERR_W-1:0] path_err_prev;
      metric_t [NUM_LEVELS-1:0] metric;
      logic [NUM_LEVELS-1:0] best;

      // Decision and cost of every symbol for every previous level. The differences to all
      // four levels are formed beside the threshold compares, and the decision only selects.
      for (genvar c = 0; c < CHAIN; c++) begin : g_symbol
        for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_prev
          logic  [NUM_LEVELS-2:0] above;
          cost_t [NUM_LEVELS-1:0] level_cost;

          for (genvar a = 0; a < NUM_LEVELS - 1; a++) begin : g_compare
            assign above[a] = (THRESH_W'(copy[m][b][c]) <<< 1) > thresholds[m][b][a];
          end

          for (genvar a = 0; a < NUM_LEVELS; a++) begin : g_level
            assign level_cost[a] = limit(difference(copy[m][b][c], expected[m][4*a+b]));
          end

          // Disordered levels are allowed, so the passed thresholds are counted
          assign candidate[c][b] = level_t'(above[0]) + level_t'(above[1]) + level_t'(above[2]);
          assign cost[c][b] = level_cost[candidate[c][b]];

          if (c < 2) begin : g_error
            assign error[c][b] = level_err[c][b][candidate[c][b]];
          end
        end
      end

      // One decision-feedback path for each level assumed before the oldest symbol. The two
      // newest steps are composed for every decision of the second oldest symbol beside the
      // first two steps, so each path ends in one select.
      level_t [NUM_LEVELS-1:0] newest_level;
      logic signed [NUM_LEVELS-1:0][ERR_W-1:0] newest_err;
      pair_t [NUM_LEVELS-1:0] newest_cost;

      for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_newest
        assign newest_level[b] = candidate[0][candidate[1][b]];
        assign newest_err[b]   = error[0][candidate[1][b]];
        assign newest_cost[b]  = pair_t'(cost[1][b]) + pair_t'(cost[0][candidate[1][b]]);
      end

      for (genvar h = 0; h < NUM_LEVELS; h++) begin : g_path
        level_t oldest;
        level_t next_oldest;
        pair_t  oldest_cost;

        assign oldest = candidate[3][h];
        assign next_oldest = candidate[2][oldest];
        assign path[h] = {
          oldest, next_oldest, candidate[1][next_oldest], newest_level[next_oldest]
        };

        assign path_err[h] = newest_err[next_oldest];
        assign path_err_prev[h] = error[1][next_oldest];

        assign oldest_cost = pair_t'(cost[3][h]) + pair_t'(cost[2][oldest]);
        assign metric[h] = METRIC_W'(oldest_cost) + METRIC_W'(newest_cost[next_oldest]);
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

      if (FITS) begin : g_fit
        always_comb begin
          position_fit[m][i/FIT_SPACING] = '0;
          for (int h = 0; h < NUM_LEVELS; h++) begin
            if (best[h]) begin
              position_fit[m][i/FIT_SPACING] = position_fit[m][i/FIT_SPACING] | metric[h];
            end
          end
        end
      end

      for (genvar h = 0; h < NUM_LEVELS; h++) begin : g_outcome
        assign model_best[m][h] = best[h];
        assign model_level[m][h] = path[h][0];
        assign model_level_prev[m][h] = path[h][1];
        assign model_err[m][h] = path_err[h];
        assign model_err_prev[m][h] = path_err_prev[h];
      end
    end

    logic [NUM_LEVELS-1:0] chosen_best;
    level_t [NUM_LEVELS-1:0] chosen_level;
    level_t [NUM_LEVELS-1:0] chosen_level_prev;
    logic signed [NUM_LEVELS-1:0][ERR_W-1:0] chosen_err;
    logic signed [NUM_LEVELS-1:0][ERR_W-1:0] chosen_err_prev;

    if (FITS) begin : g_pick
      // The chosen model's paths are selected first, from the registered choice, and only its
      // four best flags arrive late. The choice has a fourth code that never occurs, and it
      // selects the target.
      model_t pick;

      always_comb begin
        case (model_sel)
          model_t'(MODEL_EARLY): pick = model_t'(MODEL_EARLY);
          model_t'(MODEL_LATE): pick = model_t'(MODEL_LATE);
          default: pick = model_t'(MODEL_NOMINAL);
        endcase
      end

      always_comb begin
        chosen_best = '0;
        chosen_level = '0;
        chosen_level_prev = '0;
        chosen_err = '0;
        chosen_err_prev = '0;
        for (int m = 0; m < NUM_MODELS; m++) begin
          if (32'(pick) == m) begin
            chosen_best = model_best[m];
            chosen_level = model_level[m];
            chosen_level_prev = model_level_prev[m];
            chosen_err = model_err[m];
            chosen_err_prev = model_err_prev[m];
          end
        end
      end
    end else begin : g_single
      assign chosen_best = model_best[0];
      assign chosen_level = model_level[0];
      assign chosen_level_prev = model_level_prev[0];
      assign chosen_err = model_err[0];
      assign chosen_err_prev = model_err_prev[0];
    end

    always_comb begin
      decided[i] = '0;
      for (int h = 0; h < NUM_LEVELS; h++) begin
        if (chosen_best[h]) begin
          decided[i].level = decided[i].level | chosen_level[h];
          decided[i].level_prev = decided[i].level_prev | chosen_level_prev[h];
          decided[i].err = decided[i].err | chosen_err[h];
          decided[i].err_prev = decided[i].err_prev | chosen_err_prev[h];
        end
      end
      decided[i].value  = values[i][0];
      decided[i].x_sign = signs[i];
    end
  end

  // Model choice. The fits of a beat are registered in the cycle after its decisions and summed
  // in the next, where each model's excess over the target's fit is averaged over about
  // 2^FIT_AVERAGE_SHIFT beats. The lower of the two averages decides from the cycle after on,
  // if it is below its model's bias and the model also fitted the last beat better than the
  // target less its bias. The average keeps a model from being chosen on the noise of one beat,
  // and the sampling phase moves by at most four codes a beat, so the three beats of delay cost
  // little. The choice is registered a cycle ahead of the decisions it serves, so the values
  // stage can load the chosen model's levels with it.
  localparam int unsigned FIT_AVERAGE_SHIFT = 2;
  localparam int unsigned EXCESS_W = FIT_W + 1;
  localparam int unsigned AVERAGE_W = EXCESS_W + FIT_AVERAGE_SHIFT;

  // The late model is preferred by one LSB per symbol. Past a quarter UI late the first
  // pre-cursor, which no decision-feedback pass can take out, leaves every model fitting about
  // equally badly, and the late model's decisions still pull the lane back where the target's
  // hardly do.
  localparam int LATE_BIAS = (1 << FIT_AVERAGE_SHIFT) * CHAIN * FIT_K;

  typedef logic signed [EXCESS_W-1:0] excess_t;
  typedef logic signed [AVERAGE_W-1:0] average_t;

  localparam average_t LATE_LIMIT = AVERAGE_W'(LATE_BIAS);
  localparam excess_t LATE_BEAT_LIMIT = EXCESS_W'(LATE_BIAS >> FIT_AVERAGE_SHIFT);

  metric_t [NUM_MODELS-1:0][FIT_K-1:0] fit;
  fit_t [NUM_MODELS-1:0] fit_sum;
  excess_t [NUM_MODELS-1:1] excess;
  average_t [NUM_MODELS-1:1] excess_average;
  average_t [NUM_MODELS-1:1] excess_next;
  logic fit_valid;

  always_ff @(posedge clk) begin
    fit <= position_fit;
  end

  always_comb begin
    for (int m = 0; m < NUM_MODELS; m++) begin
      fit_sum[m] = '0;
      for (int f = 0; f < FIT_K; f++) begin
        fit_sum[m] = fit_sum[m] + FIT_W'(fit[m][f]);
      end
    end
  end

  for (genvar m = 1; m < NUM_MODELS; m++) begin : g_excess
    assign excess[m] = EXCESS_W'(fit_sum[m]) - EXCESS_W'(fit_sum[MODEL_NOMINAL]);
    assign excess_next[m] = excess_average[m] +
        ((AVERAGE_W'(excess[m]) <<< FIT_AVERAGE_SHIFT) - excess_average[m] >>> FIT_AVERAGE_SHIFT);
  end

  // A model must also fit the last beat better than the target, so that the target decides
  // again as soon as the lane is back at the eye centre. A model kept on by its average after
  // the lane had crossed the centre pulled it on past, by up to a quarter UI at P = 160.
  logic early_wins;
  logic late_wins;

  assign early_wins = excess_next[MODEL_EARLY] < 0 && excess[MODEL_EARLY] < 0 &&
      excess_next[MODEL_EARLY] <= excess_next[MODEL_LATE];
  assign late_wins = excess_next[MODEL_LATE] < LATE_LIMIT && excess[MODEL_LATE] < LATE_BEAT_LIMIT &&
      excess_next[MODEL_LATE] < excess_next[MODEL_EARLY];

  always_comb begin
    if (soft_reset) begin
      choice_next = model_t'(MODEL_NOMINAL);
    end else if (!fit_valid) begin
      choice_next = choice;
    end else if (early_wins) begin
      choice_next = model_t'(MODEL_EARLY);
    end else if (late_wins) begin
      choice_next = model_t'(MODEL_LATE);
    end else begin
      choice_next = model_t'(MODEL_NOMINAL);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_valid <= 1'b0;
      excess_average <= '0;
      choice <= model_t'(MODEL_NOMINAL);
      model_sel <= model_t'(MODEL_NOMINAL);
    end else begin
      choice <= choice_next;
      if (soft_reset) begin
        fit_valid <= 1'b0;
        excess_average <= '0;
        model_sel <= model_t'(MODEL_NOMINAL);
      end else begin
        fit_valid <= value_valid;
        model_sel <= choice;
        if (fit_valid) begin
          excess_average <= excess_next;
        end
      end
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
    assert (P % K == 0 && SPACING <= NUM_TAPS + CHAIN - 2 && HIST <= P)
    else $error("phase-detector spacing out of range");
    assert (K % FIT_K == 0)
    else $error("fitted positions must divide K");
  end

  property p_tag_travels;
    @(posedge clk) disable iff (!rst_n)
    in_valid && !soft_reset ##1 !soft_reset [* SLICER_LATENCY - 1] |=> pd_valid && pd_tag == $past(
        active_sel, SLICER_LATENCY + 2
    );
  endproperty
  a_tag_travels :
  assert property (p_tag_travels);

  property p_valid_has_source;
    @(posedge clk) disable iff (!rst_n) pd_valid |-> $past(
        in_valid, SLICER_LATENCY
    );
  endproperty
  a_valid_has_source :
  assert property (p_valid_has_source);

  property p_decision_bank;
    @(posedge clk) disable iff (!rst_n) value_valid |-> value_tag == $past(
        active_sel, SLICER_LATENCY + 1
    );
  endproperty
  a_decision_bank :
  assert property (p_decision_bank);

  property p_soft_reset_clears;
    @(posedge clk) disable iff (!rst_n)
    soft_reset |=> !samples_valid && !value_valid && !pd_valid ##1 !value_valid && !pd_valid
        ##1 !pd_valid;
  endproperty
  a_soft_reset_clears :
  assert property (p_soft_reset_clears);

  for (genvar i = 0; i < K; i++) begin : g_check
    for (genvar m = 0; m < ((i % FIT_SPACING == 0) ? NUM_MODELS : 1); m++) begin : g_model_check
      a_one_best_path :
      assert property (@(posedge clk) disable iff (!rst_n) value_valid |-> $onehot(
          g_decide[i].g_model[m].best
      ));

      for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_prev_check
        a_value_copy :
        assert property (@(posedge clk) disable iff (!rst_n) g_decide[i].copy[m][b] == values[i]);
      end
    end

    // A position that runs one model holds the levels of the model that decides, as position 0
    // holds them beside the other two
    if (i % FIT_SPACING != 0) begin : g_chosen_check
      a_chosen_levels :
      assert property (@(posedge clk) disable iff (!rst_n) value_valid |->
          g_decide[i].expected[0] == g_decide[0].expected[model_sel] &&
          g_decide[i].thresholds[0] == g_decide[0].thresholds[model_sel] &&
          g_decide[i].target == g_decide[0].expected[MODEL_NOMINAL]);
    end
  end

  a_model_known :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(choice) < NUM_MODELS);

  // Decisions take the choice that was registered in the cycle before
  property p_choice_leads;
    @(posedge clk) disable iff (!rst_n) value_valid |-> model_sel == $past(
        choice
    );
  endproperty
  a_choice_leads :
  assert property (p_choice_leads);

  property p_soft_reset_nominal;
    @(posedge clk) disable iff (!rst_n)
    soft_reset |=> model_sel == model_t'(MODEL_NOMINAL) && choice == model_t'(MODEL_NOMINAL);
  endproperty
  a_soft_reset_nominal :
  assert property (p_soft_reset_nominal);
`endif

endmodule
