// Timing-branch testbench: decisions, errors, values and tap signs against a reference
module tb_slicer #(
    parameter int unsigned P = 160,
    parameter int unsigned NUM_TAPS = 12,
    parameter int unsigned BEATS = 3000
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(8, P, NUM_TAPS);
  localparam int unsigned NUM_PRE = CFG.NUM_PRE;
  localparam int unsigned K = CFG.K;
  localparam int unsigned SPACING = P / K;
  localparam int unsigned FIT_K = K < 8 ? K : 8;
  localparam int unsigned FIT_SPACING = K / FIT_K;

  logic clk;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  logic in_valid = 1'b0;
  logic [P-1:0][ADC_W-1:0] in_data = '0;
  logic [P-1:0] in_sign = '0;
  logic [GAIN_W-1:0] scale_factor = GAIN_W'(1 << GAIN_FRAC);
  logic signed [OFFSET_W-1:0] scale_offset = '0;
  logic active_sel = 1'b0;
  ajr_bank_t [1:0] banks = '0;
  logic pd_valid;
  logic pd_tag;
  ajr_pd_pos_t [K-1:0] pd;

  ajr_slicer #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .in_valid(in_valid),
      .in_data(in_data),
      .in_sign(in_sign),
      .scale_factor(scale_factor),
      .scale_offset(scale_offset),
      .active_sel(active_sel),
      .banks(banks),
      .pd_valid(pd_valid),
      .pd_tag(pd_tag),
      .pd(pd)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Stimulus random source
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % int'(high - low + 1));
  endfunction

  function automatic int saturate(int value, int width);
    int high = (1 << (width - 1)) - 1;
    int low = -(1 << (width - 1));
    return value > high ? high : (value < low ? low : value);
  endfunction

  // Reference model
  typedef struct {
    longint unsigned cycle;
    logic tag;
    ajr_pd_pos_t pos[K];
    int model;
    bit clean;
    int sent[K];
    int sent_prev[K];
  } beat_t;

  real noise_sigma = 0.0;
  int unsigned noisy_checked = 0;
  int unsigned noisy_wrong = 0;
  // Each ADC sample with the offset and gain of its own beat, and the sign of the front end's
  // sample
  int stream[$];
  int offset_stream[$];
  int gain_stream[$];
  bit sign_stream[$];
  int sent_stream[$];
  beat_t expected[$];
  longint unsigned cycle;
  int unsigned errors = 0;
  int unsigned beats = BEATS;
  int unsigned checked_beats = 0;
  int unsigned tag_changes = 0;
  int unsigned clean_checked = 0;
  int unsigned level_histogram[4];
  int unsigned saturated_errors = 0;

  // Corners of the decision rule seen in the stimulus
  int unsigned threshold_ties = 0;
  int unsigned pass_ties = 0;
  int unsigned shifted_saturations = 0;
  int unsigned choice_ties = 0;
  int unsigned early_beaten_on_average = 0;
  int unsigned late_by_bias = 0;
  logic last_checked_tag = 1'b0;

  // Cleared history: no sample and no offset, so it adds nothing
  function automatic bit sample_held(int index);
    return index >= 0 && index < stream.size();
  endfunction

  function automatic bit sign_at(int index);
    return (index >= 0 && index < sign_stream.size()) ? sign_stream[index] : 1'b0;
  endfunction

  // Equalized symbol n: tap j takes x[n + NUM_PRE - j], main tap fixed at 1.0. Each tap times
  // the gain of the sample's beat is rounded to a coefficient with COEFF_DROP fraction bits
  // dropped, the offset term is exact, and the sum is rounded once, with TAP_FRAC + GAIN_FRAC
  // fraction bits.
  localparam int COEFF_DROP = 5;

  function automatic int coefficient(int tap, int gain);
    return (tap * gain + (1 << (COEFF_DROP - 1))) >>> COEFF_DROP;
  endfunction

  function automatic int equalize(int n, logic [MAX_TAPS-1:0][TAP_W-1:0] taps);
    longint acc = 0;
    for (int j = 0; j < NUM_TAPS; j++) begin
      int tap = (j == NUM_PRE) ? 64 : int'($signed(taps[j]));
      int index = n + int'(NUM_PRE) - j;
      if (sample_held(index)) begin
        acc += (longint'(stream[index]) * longint'(coefficient(tap, gain_stream[index])))
            <<< COEFF_DROP;
        acc -= longint'(offset_stream[index]) * longint'(gain_stream[index]) * longint'(tap);
      end
    end
    return saturate(int'((acc + (longint'(1) << 12)) >>> 13), EQ_W);
  endfunction

  // Front end's sample, for its sign: ((x - offset) * gain + 64) >> 7, saturated
  function automatic int front_end(int x, int offset, int gain);
    return saturate(((x - offset) * gain + 64) >>> 7, FE_W);
  endfunction

  function automatic int expected_level(ajr_bank_t bank, int a, int b);
    return int'($signed(bank.expected[4*a+b]));
  endfunction

  // Pulse models of the decisions: 0 the target, 1 with three sixteenths of a level moved from
  // the main cursor onto the post-cursor, 2 with three sixteenths taken off the post-cursor
  localparam int NUM_MODELS = 3;

  function automatic int model_level(ajr_bank_t bank, int model, int a, int b);
    int level_a = int'($signed(bank.levels[a]));
    int level_b = int'($signed(bank.levels[b]));
    int shift = model == 1 ? level_a - level_b : (model == 2 ? level_b : 0);
    return saturate(expected_level(bank, a, b) - ((3 * shift + 8) >>> 4), EXP_W);
  endfunction

  function automatic bit model_level_saturates(ajr_bank_t bank, int model, int a, int b);
    int level_a = int'($signed(bank.levels[a]));
    int level_b = int'($signed(bank.levels[b]));
    int shift = model == 1 ? level_a - level_b : (model == 2 ? level_b : 0);
    int level = expected_level(bank, a, b) - ((3 * shift + 8) >>> 4);
    return level != saturate(level, EXP_W);
  endfunction

  // 1+aD slicer of a model given the previous decision b: one step up per threshold passed
  function automatic int decide(int y, int b, ajr_bank_t bank, int model);
    int level = 0;
    for (int a = 0; a < 3; a++) begin
      if (2 * y > model_level(bank, model, a, b) + model_level(bank, model, a + 1, b)) level++;
    end
    return level;
  endfunction

  // Model choice: each model's fit of a beat less the target's, over the FIT_K positions that
  // run every model, averaged by a quarter per beat, the late model preferred by one LSB per
  // symbol (16·FIT_K in the average's units), a model taken
  // only while it also fits the last beat better than the target less that bias, and a beat
  // decided with the choice left by the beats that entered three cycles or more before it
  int model_choice = 0;
  int excess_average[NUM_MODELS];
  longint unsigned fit_cycle[$];
  int fit_excess[$][NUM_MODELS];
  int unsigned model_histogram[NUM_MODELS];

  task automatic update_choice(longint unsigned now);
    if (fit_excess.size() != fit_cycle.size()) begin
      $display("ERROR cycle %0d: %0d fits queued for %0d beats", now, fit_excess.size(),
               fit_cycle.size());
      errors++;
    end
    while (fit_cycle.size() != 0 && fit_cycle[0] + 3 <= now) begin
      int excess[NUM_MODELS];
      int next[NUM_MODELS];
      // Read the entry before removing it. Verilator assigns an unpacked array from pop_front()
      // one element at a time and pops the queue once for each element.
      excess = fit_excess[0];
      fit_excess.delete(0);
      void'(fit_cycle.pop_front());
      for (int m = 1; m < NUM_MODELS; m++) begin
        next[m] = excess_average[m] + ((4 * excess[m] - excess_average[m]) >>> 2);
        excess_average[m] = next[m];
      end
      if (next[1] < 0 && excess[1] < 0 && next[1] == next[2]) choice_ties++;
      if (next[1] < 0 && excess[1] < 0 && next[1] > next[2]) early_beaten_on_average++;
      if (next[1] < 0 && excess[1] < 0 && next[1] <= next[2]) model_choice = 1;
      else if (next[2] < int'(16 * FIT_K) && excess[2] < int'(4 * FIT_K) && next[2] < next[1])
        model_choice = 2;
      else model_choice = 0;
      if (model_choice == 2 && (next[2] >= 0 || excess[2] >= 0)) late_by_bias++;
    end
  endtask

  function automatic int abs_value(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int min_value(int a, int b);
    return a < b ? a : b;
  endfunction

  // Bank and tag as they were two cycles before the samples, gain and offset as they were in
  // the cycle before
  ajr_bank_t bank_read;
  logic bank_read_tag = 1'b0;
  ajr_bank_t entry_bank;
  logic entry_tag = 1'b0;
  int entry_gain = 128;
  int entry_offset = 0;

  // Signs of the front end's samples of this beat, driven in the next cycle
  logic [P-1:0] next_sign = '0;

  task automatic reference_beat();
    beat_t beat;
    int base;
    ajr_bank_t bank;
    int fit[NUM_MODELS];
    int excess[NUM_MODELS];
    bank = entry_bank;
    base = stream.size();
    for (int k = 0; k < P; k++) begin
      int x = int'($signed(in_data[k]));
      stream.push_back(x);
      offset_stream.push_back(entry_offset);
      gain_stream.push_back(entry_gain);
      sign_stream.push_back(front_end(x, entry_offset, entry_gain) < 0);
    end
    beat.cycle = cycle + 3;
    beat.tag   = entry_tag;
    beat.clean = 1'b1;
    update_choice(cycle);
    beat.model = model_choice;
    fit = '{default: 0};
    for (int i = 0; i < K; i++) begin
      int position = base + (i + 1) * int'(SPACING) - 1;
      int n = position - int'(NUM_PRE);
      int y0 = equalize(n, bank.taps);
      int y1 = equalize(n - 1, bank.taps);
      int y2 = equalize(n - 2, bank.taps);
      int y3 = equalize(n - 3, bank.taps);
      int chain_values[4];
      int l3, l2, l1, l0;
      chain_values = '{y3, y2, y1, y0};
      for (int model = 0; model < NUM_MODELS; model++) begin
        int best_metric = -1;
        int best_decisions[4];
        bit best_tie = 1'b0;
        bit best_saturates = 1'b0;
        bit pass_tie = 1'b0;
        // A decision-feedback pass for each level assumed before the oldest symbol; the
        // pass with the smallest sum of errors, each limited to 31, wins, the first on a tie
        for (int assumed = 0; assumed < 4; assumed++) begin
          int previous = assumed;
          int metric = 0;
          int decisions[4];
          bit tie = 1'b0;
          bit saturates = 1'b0;
          for (int c = 0; c < 4; c++) begin
            for (int a = 0; a < 4; a++) begin
              if (model_level_saturates(bank, model, a, previous)) saturates = 1'b1;
              if (a < 3 && 2 * chain_values[c] == model_level(bank, model, a, previous) +
                  model_level(bank, model, a + 1, previous)) begin
                tie = 1'b1;
              end
            end
            decisions[c] = decide(chain_values[c], previous, bank, model);
            metric += min_value(
                abs_value(chain_values[c] - model_level(bank, model, decisions[c], previous)), 31
            );
            previous = decisions[c];
          end
          if (best_metric < 0 || metric < best_metric) begin
            best_metric = metric;
            best_decisions = decisions;
            best_tie = tie;
            best_saturates = saturates;
            pass_tie = 1'b0;
          end else if (metric == best_metric && decisions != best_decisions) begin
            pass_tie = 1'b1;
          end
        end
        if (model == beat.model) begin
          l3 = best_decisions[0];
          l2 = best_decisions[1];
          l1 = best_decisions[2];
          l0 = best_decisions[3];
          if (best_tie) threshold_ties++;
          if (pass_tie) pass_ties++;
          if (best_saturates && model != 0) shifted_saturations++;
        end
        if (i % int'(FIT_SPACING) == 0) fit[model] += best_metric;
      end
      beat.pos[i].level = 2'(l0);
      beat.pos[i].level_prev = 2'(l1);
      beat.pos[i].err = ERR_W'(saturate(y0 - expected_level(bank, l0, l1), ERR_W));
      beat.pos[i].err_prev = ERR_W'(saturate(y1 - expected_level(bank, l1, l2), ERR_W));
      beat.pos[i].value = EQ_W'(y0);
      beat.pos[i].x_sign = '0;
      for (int j = 0; j < NUM_TAPS; j++) beat.pos[i].x_sign[j] = sign_at(position - j);
      if (n - 3 < 0 || n >= sent_stream.size() || sent_stream[n] < 0 || sent_stream[n-1] < 0 ||
          sent_stream[n-2] < 0 || sent_stream[n-3] < 0) begin
        beat.clean = 1'b0;
      end else begin
        beat.sent[i] = sent_stream[n];
        beat.sent_prev[i] = sent_stream[n-1];
      end
    end
    expected.push_back(beat);
    for (int m = 0; m < NUM_MODELS; m++) excess[m] = fit[m] - fit[0];
    fit_cycle.push_back(cycle);
    fit_excess.push_back(excess);
    model_histogram[beat.model]++;
  endtask

  task automatic reference_reset();
    stream.delete();
    offset_stream.delete();
    gain_stream.delete();
    sign_stream.delete();
    sent_stream.delete();
    expected.delete();
    fit_cycle.delete();
    fit_excess.delete();
    excess_average = '{default: 0};
    model_choice = 0;
  endtask

  task automatic check_outputs();
    if (expected.size() != 0 && expected[0].cycle == cycle) begin
      beat_t beat;
      beat = expected.pop_front();
      if (!pd_valid) begin
        $display("ERROR cycle %0d: missing output beat", cycle);
        errors++;
      end else begin
        if (pd_tag !== beat.tag) begin
          $display("ERROR cycle %0d: tag %0b, expected %0b", cycle, pd_tag, beat.tag);
          errors++;
        end
        for (int i = 0; i < K; i++) begin
          if (pd[i] !== beat.pos[i]) begin
            if (errors < 20) begin
              // Fields go through int, as Verilator prints $signed() of a struct field with the
              // bits above it when the field's sign bit is clear
              $display("ERROR cycle %0d position %0d: got %0d/%0d err %0d/%0d value %0d sign %h",
                       cycle, i, pd[i].level, pd[i].level_prev, int'($signed(pd[i].err)),
                       int'($signed(pd[i].err_prev)), int'($signed(pd[i].value)), pd[i].x_sign);
              $display("    expected %0d/%0d err %0d/%0d value %0d sign %h", beat.pos[i].level,
                       beat.pos[i].level_prev, int'($signed(beat.pos[i].err)),
                       int'($signed(beat.pos[i].err_prev)), int'($signed(beat.pos[i].value)),
                       beat.pos[i].x_sign);
            end
            errors++;
          end
          level_histogram[pd[i].level]++;
          if (pd[i].err == 8'sd127 || pd[i].err == -8'sd128) saturated_errors++;
          // With noise, only count wrong decisions: the rule itself is checked above
          if (beat.clean && noise_sigma > 0.0) begin
            if (int'(pd[i].level) != beat.sent[i]) noisy_wrong++;
            noisy_checked++;
          end else if (beat.clean && beat.model == 0) begin
            // A noiseless 1+aD signal through the clean bank must be decided exactly
            if (int'(pd[i].level) != beat.sent[i] || int'(pd[i].level_prev) != beat.sent_prev[i]
                || pd[i].err != 0 || pd[i].err_prev != 0) begin
              if (errors < 20) begin
                $display("ERROR cycle %0d position %0d: clean signal decided %0d/%0d, sent %0d/%0d",
                         cycle, i, pd[i].level, pd[i].level_prev, beat.sent[i], beat.sent_prev[i]);
              end
              errors++;
            end
            clean_checked++;
          end
        end
        if (checked_beats != 0 && pd_tag != last_checked_tag) tag_changes++;
        last_checked_tag = pd_tag;
        checked_beats++;
      end
    end else if (pd_valid) begin
      $display("ERROR cycle %0d: unexpected output beat", cycle);
      errors++;
    end
  endtask

  // Banks as the sequencer forms them: E[4a + b] = L[a] + alpha L[b], rounded, saturated
  function automatic ajr_bank_t make_bank(int tap_spread, int level_spread, bit default_bank);
    ajr_bank_t bank;
    int levels[4];
    bank = '0;
    if (default_bank) begin
      bank.alpha = ALPHA_DEFAULT;
      for (int a = 0; a < 4; a++) levels[a] = int'(LEVEL_DEFAULT[a]);
    end else begin
      bank.alpha = ALPHA_W'(rand_range(0, 255));
      for (int a = 0; a < 4; a++) begin
        levels[a] = int'(LEVEL_DEFAULT[a]) + rand_range(-level_spread, level_spread);
      end
      if (rand32() % 16 == 0) begin
        // Disordered levels, which the threshold rule must still follow
        int swap = levels[1];
        levels[1] = levels[2];
        levels[2] = swap;
      end
    end
    for (int a = 0; a < 4; a++) bank.levels[a] = LEVEL_W'(levels[a]);
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        int product = int'(bank.alpha) * levels[b];
        int scaled = (product + 128) >>> 8;
        bank.expected[4*a+b] = EXP_W'(saturate(levels[a] + scaled, EXP_W));
      end
    end
    for (int j = 0; j < MAX_TAPS; j++) begin
      bank.taps[j] = TAP_W'(default_bank ? 0 : rand_range(-tap_spread, tap_spread));
    end
    bank.taps[NUM_PRE] = TAP_W'(rand_range(-128, 127));
    return bank;
  endfunction

  // Expected levels and levels drawn apart over their whole ranges, so that the shifted levels
  // of the pulse models reach the 9-bit rails
  bit extreme_banks = 1'b0;

  function automatic ajr_bank_t make_extreme_bank();
    ajr_bank_t bank;
    bank = make_bank(127, 0, 1'b0);
    for (int a = 0; a < 4; a++) bank.levels[a] = LEVEL_W'(rand_range(-128, 127));
    for (int e = 0; e < NUM_EXPECTED; e++) bank.expected[e] = EXP_W'(rand_range(-256, 255));
    return bank;
  endfunction

  // Transmit state of the clean 1+aD source. It is sent at half scale through a gain of 2.0,
  // so its expected levels are twice the half-scale ones and every value lands on a level.
  localparam int CLEAN_GAIN = 2 << GAIN_FRAC;

  int previous_symbol = 0;
  int mode;
  int swap_gap;
  int phase;
  int pending_sent[P];
  int clean_beats = 0;
  int clean_offset = 0;

  function automatic int clean_sample(int symbol);
    int levels[4];
    for (int a = 0; a < 4; a++) levels[a] = int'(LEVEL_DEFAULT[a]) / 2;
    return levels[symbol] + ((int'(ALPHA_DEFAULT) * levels[previous_symbol] + 128) >>> 8);
  endfunction

  function automatic ajr_bank_t make_clean_bank();
    ajr_bank_t bank;
    bank = make_bank(0, 0, 1'b1);
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        int half = int'(LEVEL_DEFAULT[a]) / 2 +
            ((int'(ALPHA_DEFAULT) * (int'(LEVEL_DEFAULT[b]) / 2) + 128) >>> 8);
        bank.expected[4*a+b] = EXP_W'(2 * half);
      end
    end
    return bank;
  endfunction

  // Gaussian noise for the measurement runs, in ADC steps, so half the sigma given in steps of
  // the equalized value

  function automatic int gaussian_noise();
    real u1 = (real'(rand32() % 1000000) + 1.0) / 1000001.0;
    real u2 = real'(rand32() % 1000000) / 1000000.0;
    return int'(noise_sigma / 2.0 * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307 * u2));
  endfunction

  initial begin
    int seed;
    int sigma_tenths;
    cycle = 0;
    if ($value$plusargs("seed=%d", seed)) rng_state = 32'h9E37_79B9 ^ seed;
    void'($value$plusargs("beats=%d", beats));
    if ($value$plusargs("noise=%d", sigma_tenths)) noise_sigma = real'(sigma_tenths) / 10.0;
    if ($test$plusargs("extreme_banks")) extreme_banks = 1'b1;
    void'(rand32());

    banks[0] = make_bank(40, 8, 1'b0);
    banks[1] = make_bank(40, 8, 1'b0);
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    swap_gap = 3;
    for (int beat = 0; beat < beats; beat++) begin
      phase = beat * 5 / beats;
      mode  = (beat / 89) % 3;

      #1;
      in_sign  = next_sign;
      in_valid = (rand32() % 12) != 0;

      if (phase == 4) begin
        // Noiseless 1+aD signal through the clean bank, loaded two idle beats ahead, as the
        // first clean beat reads its bank two cycles before its samples
        clean_beats++;
        if (clean_beats == 1) begin
          banks[0] = make_clean_bank();
          banks[1] = make_clean_bank();
          clean_offset = rand_range(-20, 20);
          scale_factor = GAIN_W'(CLEAN_GAIN);
          scale_offset = OFFSET_W'(clean_offset);
        end
        in_valid   = clean_beats > 2;
        active_sel = (rand32() & 1) != 0;
        for (int k = 0; k < P; k++) begin
          automatic int symbol = rand_range(0, 3);
          in_data[k] =
              ADC_W'(saturate(clean_sample(symbol) + clean_offset + gaussian_noise(), ADC_W));
          pending_sent[k] = symbol;
          previous_symbol = symbol;
        end
      end else begin
        for (int k = 0; k < P; k++) begin
          case (mode)
            0: in_data[k] = ADC_W'(rand_range(-64, 63));
            1: in_data[k] = ADC_W'((rand_range(0, 3) * 2 - 3) * 8 + rand_range(-5, 5));
            default: in_data[k] = ADC_W'(rand_range(-40, 40));
          endcase
          pending_sent[k] = -1;
        end

        // Gain and offset of the next beat, often changed so that the history products of a
        // value take another gain than its new ones
        if (rand32() % 3 == 0) begin
          scale_factor = GAIN_W'((rand32() % 8 == 0) ? rand_range(0, 1023) : rand_range(96, 320));
        end
        if (rand32() % 4 == 0) begin
          scale_offset =
              OFFSET_W'((rand32() % 8 == 0) ? rand_range(-128, 127) : rand_range(-20, 20));
        end
        if (phase == 0 || phase == 2) begin
          active_sel = (rand32() & 1) != 0;
        end else if (--swap_gap <= 0) begin
          if (extreme_banks && rand32() % 4 == 0) banks[!active_sel] = make_extreme_bank();
          else banks[!active_sel] = make_bank((rand32() % 2 == 0) ? 127 : 30, 16, 1'b0);
          active_sel = !active_sel;
          swap_gap = rand_range(2, 6);
        end
      end

      soft_reset = (phase != 4) && (rand32() % 211) == 0;
      if (beat == beats / 2 + 7) begin
        #2 rst_n = 1'b0;
        reference_reset();
        @(posedge clk);
        @(posedge clk);
        #3 rst_n = 1'b1;
      end
      @(posedge clk);
    end
    #1 in_valid = 1'b0;
    in_sign = next_sign;
    soft_reset = 1'b0;
    repeat (5) @(posedge clk);
    #1;

    if (checked_beats < beats / 2) begin
      $display("ERROR: only %0d beats checked", checked_beats);
      errors++;
    end
    if (tag_changes < beats / 10) begin
      $display("ERROR: only %0d tag changes seen", tag_changes);
      errors++;
    end
    if (noise_sigma > 0.0) begin
      $display("noise sigma %0.1f LSB: %0d of %0d tentative decisions wrong (%0.2e)", noise_sigma,
               noisy_wrong, noisy_checked, real'(noisy_wrong) / real'(noisy_checked));
      if (noisy_checked < K * beats / 10) begin
        $display("ERROR: only %0d noisy positions checked", noisy_checked);
        errors++;
      end
    end else if (clean_checked < K * beats / 10) begin
      $display("ERROR: only %0d clean positions checked", clean_checked);
      errors++;
    end
    if (saturated_errors == 0) begin
      $display("ERROR: no saturated slicer error seen");
      errors++;
    end
    if (threshold_ties == 0 || pass_ties == 0 || early_beaten_on_average == 0 || late_by_bias == 0)
    begin
      $display("ERROR: a corner of the model choice or of the passes was never reached");
      errors++;
    end
    if ($test$plusargs("require_choice_tie") && choice_ties == 0) begin
      $display("ERROR: the early and late averages were never equal with the early model eligible");
      errors++;
    end
    if (extreme_banks && shifted_saturations == 0) begin
      $display("ERROR: no shifted level saturated");
      errors++;
    end
    for (int m = 0; m < NUM_MODELS; m++) begin
      if (model_histogram[m] == 0) begin
        $display("ERROR: model %0d never chosen", m);
        errors++;
      end
    end
    for (int a = 0; a < 4; a++) begin
      if (level_histogram[a] == 0) begin
        $display("ERROR: level %0d never decided", a);
        errors++;
      end
    end
    $display("cover threshold tie: %0d", threshold_ties);
    $display("cover pass tie: %0d", pass_ties);
    $display("cover saturated shifted level: %0d", shifted_saturations);
    $display("cover choice tie: %0d", choice_ties);
    $display("cover early beaten on average: %0d", early_beaten_on_average);
    $display("cover late by bias: %0d", late_by_bias);
    $display(
        "P=%0d taps=%0d K=%0d: %0d beats, %0d tag changes, %0d clean positions, %0d saturated errors, beats by model %0d %0d %0d",
        P, NUM_TAPS, K, checked_beats, tag_changes, clean_checked, saturated_errors,
        model_histogram[0], model_histogram[1], model_histogram[2]);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      check_outputs();
      if (soft_reset) begin
        reference_reset();
      end else if (in_valid) begin
        for (int k = 0; k < P; k++) sent_stream.push_back(pending_sent[k]);
        reference_beat();
      end
    end
    for (int k = 0; k < P; k++) begin
      next_sign[k] = front_end(int'($signed(in_data[k])), entry_offset, entry_gain) < 0;
    end
    entry_bank = bank_read;
    entry_tag = bank_read_tag;
    bank_read = banks[active_sel];
    bank_read_tag = active_sel;
    entry_gain = int'(scale_factor);
    entry_offset = int'(scale_offset);
  end

  initial begin
    int unsigned watchdog_beats = BEATS;
    void'($value$plusargs("beats=%d", watchdog_beats));
    repeat (4 * watchdog_beats + 1000) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1);
  end

endmodule
