// Timing branch: tentative decisions and errors at K positions per beat.
// The branch starts from the ADC samples, beside the front end, with the bank's taps scaled by
// the beat's gain a cycle ahead and rounded to COEF_W bits. The products stage reduces every
// value to two carry-save rows and the values stage adds the exact offset term and rounds. The
// decision stage runs four decision-feedback paths along each chain of CHAIN values with the
// levels of the pulse model chosen from recent beats, and FIT_K positions also run the other
// two models, whose fits make that choice.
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
  localparam int unsigned SCALE_W = TAP_W + GAIN_W;
  localparam int unsigned COEF_SHIFT = 5;
  localparam int unsigned COEF_W = SCALE_W - COEF_SHIFT;
  localparam int unsigned PAIR_W = COEF_W + 1;
  localparam int unsigned NUM_PAIRS = (NUM_TAPS + 1) / 2;
  localparam int unsigned OFFSET_PROD_W = OFFSET_W + GAIN_W;
  localparam int unsigned TAP_SUM_W = TAP_W + $clog2(MAX_TAPS);
  localparam int unsigned SUM_W = 30;
  localparam int unsigned SUM_FRAC = TAP_FRAC + GAIN_FRAC;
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

  typedef logic [1:0] level_t;
  typedef logic signed [EQ_W-1:0] value_t;
  typedef logic signed [EXP_W-1:0] expected_t;
  typedef logic signed [THRESH_W-1:0] thresh_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [COST_W:0] pair_t;
  typedef logic signed [SCALE_W-1:0] scale_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [PAIR_W-1:0] pair_sum_t;
  typedef logic signed [OFFSET_PROD_W-1:0] offset_prod_t;
  typedef logic signed [TAP_SUM_W-1:0] tap_sum_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [MODEL_W-1:0] model_t;
  typedef logic [FIT_W-1:0] fit_t;

  localparam cost_t COST_MAX = '1;

  // Products of the scale stage and the offset terms, written as rows of the unsigned or wider
  // operand masked by one bit of the signed 8-bit one. A multiplier of synthesis's own recoded
  // the taps in a carry chain that every product of the tap shared, which missed the clock.
  function automatic scale_t scale_product(logic signed [TAP_W-1:0] tap, logic [GAIN_W-1:0] gain);
    scale_t sum;
    sum = '0;
    for (int b = 0; b < TAP_W - 1; b++) begin
      sum = sum + (SCALE_W'(gain & {GAIN_W{tap[b]}}) << b);
    end
    return sum - (SCALE_W'(gain & {GAIN_W{tap[TAP_W-1]}}) << (TAP_W - 1));
  endfunction

  // Tap times gain, rounded to COEF_W bits. The offset term stays exact.
  function automatic coef_t coefficient(logic signed [TAP_W-1:0] tap, logic [GAIN_W-1:0] gain);
    // verilator lint_off UNUSEDSIGNAL
    scale_t rounded;
    // verilator lint_on UNUSEDSIGNAL
    rounded = scale_product(tap, gain) + SCALE_W'(1 << (COEF_SHIFT - 1));
    return rounded[SCALE_W-1:COEF_SHIFT];
  endfunction

  function automatic sum_t offset_product(offset_prod_t offset, tap_sum_t split);
    sum_t extended;
    sum_t sum;
    extended = SUM_W'(offset);
    sum = '0;
    for (int b = 0; b < TAP_SUM_W - 1; b++) begin
      sum = sum + ((extended & {SUM_W{split[b]}}) << b);
    end
    return sum - ((extended & {SUM_W{split[TAP_SUM_W-1]}}) << (TAP_SUM_W - 1));
  endfunction

  // Carry-save reduction of the products stage. Every 3:2 level turns three rows into two, and
  // the rows left over pass to the next level.
  localparam int unsigned ROWS = NUM_PAIRS * ADC_W;
  localparam int unsigned CARRY_ROWS = 2;

  // The tree works modulo 2^TREE_W. Shifted by COEF_SHIFT its rows are exact modulo 2^SUM_W,
  // which holds every value.
  localparam int unsigned TREE_W = SUM_W - COEF_SHIFT;

  typedef logic [TREE_W-1:0] tree_t;

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count;
    count = ROWS;
    for (int l = 0; l < level; l++) begin
      count = count / 3 * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned num_levels();
    int unsigned count;
    int unsigned level;
    count = ROWS;
    level = 0;
    while (count > CARRY_ROWS) begin
      count = count / 3 * 2 + count % 3;
      level++;
    end
    return level;
  endfunction

  function automatic int unsigned level_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int l = 0; l < level; l++) begin
      base += rows_at(l);
    end
    return base;
  endfunction

  localparam int unsigned LEVELS = num_levels();
  localparam int unsigned TREE_SIZE = level_base(LEVELS + 1);
  localparam int unsigned OUT_BASE = level_base(LEVELS);

  // The products of two neighbouring taps are written together as ADC_W rows. Row b holds
  // the first coefficient, the second or their sum, as bit b of the two samples selects, so a
  // row bit is one AND-OR cell where two AND rows cost two cells and a full adder. The sign bit
  // of every row is inverted and the row taken as unsigned, the row of the sign bits of x is
  // subtracted, and the corrections of all rows and the rounding go into one constant.
  localparam longint ROW_BIAS = -(longint'(1) << (PAIR_W - 1)) * ((longint'(1) << ADC_W) - 1) +
      (longint'(1) << (ADC_W - 1));
  localparam longint SUM_BIAS = (longint'(1) << (SUM_FRAC - 1)) +
      ((longint'(NUM_PAIRS) * ROW_BIAS) <<< COEF_SHIFT);

  // Scale stage: the entering bank's taps times the gain of the beat in the next cycle and of
  // the last beat before it, rounded, the tap sums for the offset term and the offset times the gain.
  // It runs in every cycle, on the bank read two cycles and the scale one cycle before the
  // samples arrive.
  logic entering;
  logic [GAIN_W-1:0] factor_now;
  logic [GAIN_W-1:0] factor_last;
  offset_prod_t offset_now;
  offset_prod_t offset_last;
  coef_t [NUM_TAPS-1:0] scale_new;
  coef_t [NUM_TAPS-1:0] scale_entered;
  coef_t [NUM_TAPS-1:0] scale_held;
  coef_t [NUM_TAPS-1:0] scale_history;
  pair_sum_t [NUM_PAIRS-1:0] pair_new;
  pair_sum_t [NUM_PAIRS-1:0] pair_entered;
  pair_sum_t [NUM_PAIRS-1:0] pair_held;
  pair_sum_t [NUM_PAIRS-1:0] straddle_entered;
  pair_sum_t [NUM_PAIRS-1:0] straddle_held;
  // Not every pair falls on the last beat, or across the beats, at every P
  // verilator lint_off UNUSEDSIGNAL
  pair_sum_t [NUM_PAIRS-1:0] pair_history;
  pair_sum_t [NUM_PAIRS-1:0] straddle_history;
  // verilator lint_on UNUSEDSIGNAL
  logic last_entered;
  tap_sum_t [NUM_TAPS:0] split_new;
  tap_sum_t [NUM_TAPS:0] split_history;
  expected_t [NUM_MODELS-1:0][NUM_EXPECTED-1:0] entry_expected;
  logic entry_tag;

  assign entering = in_valid && !soft_reset;

  // Bank stage, a cycle before the scale stage. The bank is registered as it is read, so the
  // multipliers start from registers.
  logic signed [NUM_TAPS-1:0][TAP_W-1:0] taps;
  expected_t [NUM_EXPECTED-1:0] bank_expected;
  logic signed [NUM_LEVELS-1:0][LEVEL_W-1:0] bank_levels;
  logic bank_tag;

  for (genvar j = 0; j < NUM_TAPS; j++) begin : g_bank_tap
    if (j == NUM_PRE) begin : g_main
      assign taps[j] = TAP_ONE;
    end else begin : g_other
      logic signed [TAP_W-1:0] held;

      always_ff @(posedge clk) begin
        held <= banks[active_sel].taps[j];
      end

      assign taps[j] = held;
    end
  end

  always_ff @(posedge clk) begin
    bank_expected <= banks[active_sel].expected;
    bank_levels <= banks[active_sel].levels;
    bank_tag <= active_sel;
  end

  for (genvar j = 0; j < NUM_TAPS; j++) begin : g_tap
    // Both history products are registered, and the products stage selects with the
    // registered valid. In_valid arrives with the ADC word's input delay, and synthesis
    // moved a select here in front of the multiplier.
    always_ff @(posedge clk) begin
      scale_new[j] <= coefficient(taps[j], scale_factor);
      scale_entered[j] <= coefficient(taps[j], factor_now);
      scale_held[j] <= coefficient(taps[j], factor_last);
    end

    assign scale_history[j] = last_entered ? scale_entered[j] : scale_held[j];
  end

  // Sums of the two coefficients of every pair: both on the new beat, both on the last one, and
  // the first on the new beat with the second on the last, where a value's window crosses the
  // beat between them. A lone last tap pairs with zero.
  for (genvar g = 0; g < NUM_PAIRS; g++) begin : g_pair
    localparam int unsigned FIRST = 2 * g;
    localparam int unsigned SECOND = 2 * g + 1;

    pair_sum_t first_new;
    pair_sum_t second_new;
    pair_sum_t second_entered;
    pair_sum_t second_held;

    assign first_new = PAIR_W'(coefficient(taps[FIRST], scale_factor));

    if (SECOND < NUM_TAPS) begin : g_two
      assign second_new = PAIR_W'(coefficient(taps[SECOND], scale_factor));
      assign second_entered = PAIR_W'(coefficient(taps[SECOND], factor_now));
      assign second_held = PAIR_W'(coefficient(taps[SECOND], factor_last));
    end else begin : g_one
      assign second_new = '0;
      assign second_entered = '0;
      assign second_held = '0;
    end

    always_ff @(posedge clk) begin
      pair_new[g] <= first_new + second_new;
      pair_entered[g] <= PAIR_W'(coefficient(taps[FIRST], factor_now)) + second_entered;
      pair_held[g] <= PAIR_W'(coefficient(taps[FIRST], factor_last)) + second_held;
      straddle_entered[g] <= first_new + second_entered;
      straddle_held[g] <= first_new + second_held;
    end

    assign pair_history[g] = last_entered ? pair_entered[g] : pair_held[g];
    assign straddle_history[g] = last_entered ? straddle_entered[g] : straddle_held[g];
  end

  // Tap sums of every split, negated so that the offset times the gain needs no negation
  for (genvar m = 0; m <= NUM_TAPS; m++) begin : g_split
    tap_sum_t new_sum;
    tap_sum_t history_sum;

    always_comb begin
      new_sum = '0;
      history_sum = '0;
      for (int j = 0; j < NUM_TAPS; j++) begin
        if (j < m) begin
          new_sum = new_sum - TAP_SUM_W'($signed(taps[j]));
        end else begin
          history_sum = history_sum - TAP_SUM_W'($signed(taps[j]));
        end
      end
    end

    always_ff @(posedge clk) begin
      split_new[m] <= new_sum;
      split_history[m] <= history_sum;
    end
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

  // The beat's gain, offset and tag are taken in every cycle, in reset too, so the first beat
  // after reset has its own
  always_ff @(posedge clk) begin
    factor_now <= scale_factor;
    offset_now <= scale_product(scale_offset, scale_factor);
    entry_tag  <= bank_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_entered <= 1'b0;
    end else begin
      last_entered <= entering;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_last <= '0;
      offset_last <= '0;
    end else if (soft_reset) begin
      factor_last <= '0;
      offset_last <= '0;
    end else if (in_valid) begin
      factor_last <= factor_now;
      offset_last <= offset_now;
    end
  end

  // Products stage. A value's sample at window index below HIST belongs to the last beat, and
  // its product and offset take that beat's gain and offset. The offset term of a value depends
  // only on how many of its taps fall on the new beat (split m).
  logic [HIST-1:0][ADC_W-1:0] history;
  logic [WINDOW-1:0][ADC_W-1:0] window;
  tree_t [K-1:0][CHAIN-1:0][CARRY_ROWS-1:0] carry_rows;
  sum_t [NUM_TAPS:0] offset_new;
  sum_t [NUM_TAPS:0] offset_history;
  logic products_valid;
  logic products_tag;
  expected_t [NUM_MODELS-1:0][NUM_EXPECTED-1:0] products_expected;
  thresh_t [NUM_MODELS-1:0][NUM_LEVELS-1:0][NUM_LEVELS-2:0] products_thresholds;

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

  for (genvar m = 0; m <= NUM_TAPS; m++) begin : g_offset
    always_ff @(posedge clk) begin
      offset_new[m] <= offset_product(offset_now, split_new[m]);
      offset_history[m] <= offset_product(offset_last, split_history[m]);
    end
  end

  for (genvar i = 0; i < K; i++) begin : g_position
    localparam int unsigned POS = (i + 1) * SPACING - 1;

    for (genvar c = 0; c < CHAIN; c++) begin : g_chain
      // All levels share one array, which the simulator must split to see that no level
      // reads itself
      tree_t tree[TREE_SIZE]  /*verilator split_var*/;

      // Rows of every pair of products
      for (genvar g = 0; g < NUM_PAIRS; g++) begin : g_product
        localparam int unsigned FIRST = 2 * g;
        localparam int unsigned SECOND = 2 * g + 1;
        localparam int unsigned INDEX = POS - c + HIST - FIRST;

        logic [ADC_W-1:0] first_sample;
        logic [ADC_W-1:0] second_sample;
        pair_sum_t first;
        pair_sum_t second;
        pair_sum_t both;

        assign first_sample = window[INDEX];

        if (SECOND < NUM_TAPS) begin : g_two
          assign second_sample = window[INDEX-1];
          if (INDEX < HIST) begin : g_history
            assign first  = PAIR_W'(scale_history[FIRST]);
            assign second = PAIR_W'(scale_history[SECOND]);
            assign both   = pair_history[g];
          end else if (INDEX == HIST) begin : g_straddle
            assign first  = PAIR_W'(scale_new[FIRST]);
            assign second = PAIR_W'(scale_history[SECOND]);
            assign both   = straddle_history[g];
          end else begin : g_new
            assign first  = PAIR_W'(scale_new[FIRST]);
            assign second = PAIR_W'(scale_new[SECOND]);
            assign both   = pair_new[g];
          end
        end else begin : g_one
          assign second_sample = '0;
          assign second = '0;
          assign first = PAIR_W'((INDEX < HIST) ? scale_history[FIRST] : scale_new[FIRST]);
          assign both = first;
        end

        for (genvar b = 0; b < ADC_W; b++) begin : g_row
          logic [PAIR_W-1:0] picked;

          assign picked = (first & {PAIR_W{first_sample[b] & !second_sample[b]}}) |
              (second & {PAIR_W{!first_sample[b] & second_sample[b]}}) |
              (both & {PAIR_W{first_sample[b] & second_sample[b]}});

          if (b == ADC_W - 1) begin : g_negative
            assign tree[g*ADC_W+b] = tree_t'({picked[PAIR_W-1], ~picked[PAIR_W-2:0]}) << b;
          end else begin : g_positive
            assign tree[g*ADC_W+b] = tree_t'({~picked[PAIR_W-1], picked[PAIR_W-2:0]}) << b;
          end
        end
      end

      // 3:2 levels
      for (genvar l = 0; l < LEVELS; l++) begin : g_level
        localparam int unsigned IN_BASE = level_base(l);
        localparam int unsigned NEXT_BASE = level_base(l + 1);
        localparam int unsigned GROUPS = rows_at(l) / 3;

        for (genvar g = 0; g < GROUPS; g++) begin : g_adder
          tree_t a;
          tree_t b;
          tree_t d;

          assign a = tree[IN_BASE+3*g];
          assign b = tree[IN_BASE+3*g+1];
          assign d = tree[IN_BASE+3*g+2];
          assign tree[NEXT_BASE+2*g] = a ^ b ^ d;
          assign tree[NEXT_BASE+2*g+1] = ((a & b) | (a & d) | (b & d)) << 1;
        end

        for (genvar r = 0; r < rows_at(l) % 3; r++) begin : g_pass
          assign tree[NEXT_BASE+2*GROUPS+r] = tree[IN_BASE+3*GROUPS+r];
        end
      end

      for (genvar r = 0; r < CARRY_ROWS; r++) begin : g_out
        if (r < rows_at(LEVELS)) begin : g_used
          always_ff @(posedge clk) begin
            carry_rows[i][c][r] <= tree[OUT_BASE+r];
          end
        end else begin : g_empty
          assign carry_rows[i][c][r] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    products_expected <= entry_expected;
  end

  for (genvar m = 0; m < NUM_MODELS; m++) begin : g_thresh_model
    for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_thresh_prev
      for (genvar a = 0; a < NUM_LEVELS - 1; a++) begin : g_thresh_level
        always_ff @(posedge clk) begin
          products_thresholds[m][b][a] <= THRESH_W'($signed(entry_expected[m][4*a+b])) +
              THRESH_W'($signed(entry_expected[m][4*(a+1)+b]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      products_valid <= 1'b0;
      products_tag   <= 1'b0;
    end else begin
      products_valid <= entering;
      products_tag   <= entry_tag;
    end
  end

  // Values stage: the carry-save rows, the offset term and the rounding in one sum, then the
  // saturation to EQ_W. The signs of the front end's samples arrive in this cycle.
  value_t [K-1:0][CHAIN-1:0] value_next;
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
    end else if (products_valid) begin
      sign_history <= in_sign[P-1-:HIST];
    end
  end

  for (genvar i = 0; i < K; i++) begin : g_value
    localparam int unsigned POS = (i + 1) * SPACING - 1;

    for (genvar c = 0; c < CHAIN; c++) begin : g_chain
      localparam int NEWEST = int'(POS) - int'(c);
      localparam int unsigned SPLIT = NEWEST < 0 ? 0 :
          (NEWEST + 1 > int'(NUM_TAPS) ? NUM_TAPS : NEWEST + 1);

      sum_t sum;
      logic signed [SUM_W-SUM_FRAC-1:0] rounded;
      value_t clipped;

      always_comb begin
        sum = sum_t'(SUM_BIAS) + offset_new[SPLIT] + offset_history[SPLIT];
        for (int r = 0; r < CARRY_ROWS; r++) begin
          sum = sum + (sum_t'(carry_rows[i][c][r]) << COEF_SHIFT);
        end
      end

      assign rounded = (SUM_W - SUM_FRAC)'($signed(sum) >>> SUM_FRAC);

      always_comb begin
        if (rounded > $signed((SUM_W - SUM_FRAC)'(2 ** (EQ_W - 1) - 1))) begin
          clipped = {1'b0, {(EQ_W - 1) {1'b1}}};
        end else if (rounded < -$signed((SUM_W - SUM_FRAC)'(2 ** (EQ_W - 1)))) begin
          clipped = {1'b1, {(EQ_W - 1) {1'b0}}};
        end else begin
          clipped = rounded[EQ_W-1:0];
        end
      end

      assign value_next[i][c] = clipped;
    end

    for (genvar j = 0; j < MAX_TAPS; j++) begin : g_sign
      if (j < NUM_TAPS) begin : g_used
        always_ff @(posedge clk) begin
          signs[i][j] <= sign_window[POS+HIST-j];
        end
      end else begin : g_unused
        assign signs[i][j] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    values <= value_next;
  end

  logic value_valid;
  logic value_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_valid <= 1'b0;
      value_tag   <= 1'b0;
    end else if (soft_reset) begin
      value_valid <= 1'b0;
      value_tag   <= products_tag;
    end else begin
      value_valid <= products_valid;
      value_tag   <= products_tag;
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
    value_t [NUM_LEVELS-1:0][1:0] error_copy;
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

    // The errors against the target read copies of their own, so the decision copies on the
    // path into pd drive only the compares and costs
    for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_error_copy
      (* keep *)
      always_ff @(posedge clk) begin
        error_copy[b] <= value_next[i][1:0];
      end
    end

    if (FITS) begin : g_all_models
      (* keep *)
      always_ff @(posedge clk) begin
        expected   <= products_expected;
        thresholds <= products_thresholds;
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
            expected[0]   <= products_expected[MODEL_EARLY];
            thresholds[0] <= products_thresholds[MODEL_EARLY];
          end
          model_t'(MODEL_LATE): begin
            expected[0]   <= products_expected[MODEL_LATE];
            thresholds[0] <= products_thresholds[MODEL_LATE];
          end
          default: begin
            expected[0]   <= products_expected[MODEL_NOMINAL];
            thresholds[0] <= products_thresholds[MODEL_NOMINAL];
          end
        endcase
        target <= products_expected[MODEL_NOMINAL];
      end
    end

    logic signed [1:0][NUM_LEVELS-1:0][NUM_LEVELS-1:0][ERR_W-1:0] level_err;
    logic [MODELS_HERE-1:0][NUM_LEVELS-1:0] model_best;
    logic [MODELS_HERE-1:0][NUM_LEVELS-1:0] model_best_errors;
    level_t [MODELS_HERE-1:0][NUM_LEVELS-1:0] model_level;
    level_t [MODELS_HERE-1:0][NUM_LEVELS-1:0] model_level_prev;
    logic signed [MODELS_HERE-1:0][NUM_LEVELS-1:0][ERR_W-1:0] model_err;
    logic signed [MODELS_HERE-1:0][NUM_LEVELS-1:0][ERR_W-1:0] model_err_prev;

    // Errors against the target's levels of the position's symbol and the one before it, for
    // every previous level
    for (genvar c = 0; c < 2; c++) begin : g_error
      for (genvar b = 0; b < NUM_LEVELS; b++) begin : g_prev
        for (genvar a = 0; a < NUM_LEVELS; a++) begin : g_level
          assign level_err[c][b][a] = saturate(difference(error_copy[b][c], target[4*a+b]));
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
      (* keep *) logic [NUM_LEVELS-1:0] best_errors;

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

      // The same flags again for the error fields. One set drove all twenty output bits and the
      // fit from the end of the stage.
      always_comb begin
        for (int h = 0; h < NUM_LEVELS; h++) begin
          best_errors[h] = 1'b1;
          for (int j = 0; j < NUM_LEVELS; j++) begin
            if (j < h && metric[j] <= metric[h]) begin
              best_errors[h] = 1'b0;
            end
            if (j > h && metric[j] < metric[h]) begin
              best_errors[h] = 1'b0;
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
        assign model_best_errors[m][h] = best_errors[h];
        assign model_level[m][h] = path[h][0];
        assign model_level_prev[m][h] = path[h][1];
        assign model_err[m][h] = path_err[h];
        assign model_err_prev[m][h] = path_err_prev[h];
      end
    end

    logic [NUM_LEVELS-1:0] chosen_best;
    logic [NUM_LEVELS-1:0] chosen_best_errors;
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
        chosen_best_errors = '0;
        chosen_level = '0;
        chosen_level_prev = '0;
        chosen_err = '0;
        chosen_err_prev = '0;
        for (int m = 0; m < NUM_MODELS; m++) begin
          if (32'(pick) == m) begin
            chosen_best = model_best[m];
            chosen_best_errors = model_best_errors[m];
            chosen_level = model_level[m];
            chosen_level_prev = model_level_prev[m];
            chosen_err = model_err[m];
            chosen_err_prev = model_err_prev[m];
          end
        end
      end
    end else begin : g_single
      assign chosen_best = model_best[0];
      assign chosen_best_errors = model_best_errors[0];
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
        end
        if (chosen_best_errors[h]) begin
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
    assert (rows_at(LEVELS) <= CARRY_ROWS)
    else $error("carry-save reduction incomplete");
    assert (OFFSET_W == TAP_W)
    else $error("the offset product takes the offset as an 8-bit tap");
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
    soft_reset |=> !products_valid && !value_valid && !pd_valid ##1 !value_valid && !pd_valid
        ##1 !pd_valid;
  endproperty
  a_soft_reset_clears :
  assert property (p_soft_reset_clears);

  // The history products take the gain of the beat that left the samples
  property p_history_gain;
    @(posedge clk) disable iff (!rst_n) entering |=> factor_last == $past(
        factor_now
    );
  endproperty
  a_history_gain :
  assert property (p_history_gain);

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
