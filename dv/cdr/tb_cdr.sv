// Clock-recovery unit test against a beat-level model of the loop equations
module tb_cdr
  import ajr_pkg::*;
#(
    parameter int unsigned SYMBOLS   = 160,
    // Detector positions other than the build's, a power of two, or 0 for the build's own
    parameter int unsigned POSITIONS = 0
);

  function automatic ajr_cfg_t test_cfg();
    ajr_cfg_t cfg;
    cfg = ajr_cfg_small(8, SYMBOLS, 12);
    if (POSITIONS != 0) cfg.K = POSITIONS;
    return cfg;
  endfunction

  localparam ajr_cfg_t CFG = test_cfg();
  localparam int unsigned K = CFG.K;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned TRIAL_BEATS = 1024;
  localparam longint STEP_ONE = 64'sd1 << STEP_FRAC;
  localparam longint STEP_LIMIT = 4 * STEP_ONE;
  localparam longint INTEG_LIMIT = (64'sd1 << (INTEG_W - 1));
  localparam int LOG2K = $clog2(K);
  localparam int KP_LEFT = 12 + 4 - LOG2K;
  localparam int KI_LEFT = 14 + 4 - LOG2K;
  localparam longint DRIFT_LIMIT = (64'sd1 << (STEP_FRAC + 17)) - 1;
  localparam longint GUARD = 64'sd1536 << STEP_FRAC;
  localparam longint HOME = 64'sd32 << STEP_FRAC;

  logic clk;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  logic cdr_run = 1'b0;
  logic signal_detect = 1'b0;
  logic [3:0] kp_shift = 4'd4;
  logic [3:0] ki_shift = 4'd10;
  logic [7:0] lock_thresh = 8'd16;
  logic pd_valid = 1'b0;
  ajr_pd_pos_t [K-1:0] pd = '0;
  logic signed [STEP_W-1:0] freq = '0;
  logic freq_valid = 1'b0;
  logic signed [STEP_W-1:0] common_step = '0;
  logic signed [STEP_W-1:0] transfer = '0;

  logic [PI_W-1:0] pi_code;
  logic signed [STEP_W-1:0] step;
  logic signed [INTEG_W-1:0] integrator;
  logic tracking;
  logic cdr_lock;

  ajr_cdr #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .cdr_run(cdr_run),
      .signal_detect(signal_detect),
      .kp_shift(kp_shift),
      .ki_shift(ki_shift),
      .lock_thresh(lock_thresh),
      .pd_valid(pd_valid),
      .pd(pd),
      .freq(freq),
      .freq_valid(freq_valid),
      .common_step(common_step),
      .transfer(transfer),
      .pi_code(pi_code),
      .step(step),
      .integrator(integrator),
      .tracking(tracking),
      .cdr_lock(cdr_lock)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Random numbers
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % longint'(longint'(high) - longint'(low) + 1));
  endfunction

  // Model of the loop, beat by beat
  longint m_phase;
  longint m_step;
  bit m_tracking;
  longint m_integ;
  longint m_base;
  longint m_drift;
  longint m_common_hold;
  longint m_steer;
  bit m_recentre;
  longint m_gain_hold;
  longint m_comp;
  longint m_kp_comp;
  int m_kp;
  int m_ki;
  longint m_pd_prev;
  bit m_pd_prev_valid;
  bit m_search;
  int m_quiet_beats;
  int m_big_average;
  int m_big_prev;
  longint m_pd_average;
  int m_lock_thresh;
  int m_dwell;
  int m_unlock_dwell;
  bit m_lock;
  int errors = 0;
  longint checks = 0;

  function automatic int level_value(logic [1:0] level);
    return 2 * int'(level) - 3;
  endfunction

  function automatic longint detector();
    longint sum = 0;
    if (!pd_valid) return 0;
    for (int k = 0; k < K; k++) begin
      sum += longint'(pd[k].err) * level_value(pd[k].level_prev) -
          longint'(pd[k].err_prev) * level_value(pd[k].level);
    end
    return sum;
  endfunction

  function automatic longint gain_error();
    longint sum = 0;
    if (!pd_valid) return 0;
    for (int k = 0; k < K; k++) sum += longint'(pd[k].err) * level_value(pd[k].level);
    return sum;
  endfunction

  function automatic longint scale(longint value, int base, int shift);
    return (value * (64'sd1 << base)) >>> shift;
  endfunction

  function automatic longint clamp(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint saturate_integ(longint value);
    if (value > INTEG_LIMIT - 1) return INTEG_LIMIT - 1;
    if (value < -INTEG_LIMIT) return -INTEG_LIMIT;
    return value;
  endfunction

  task automatic model_reset();
    m_phase = 0;
    m_step = 0;
    m_tracking = 0;
    m_integ = 0;
    m_base = 0;
    m_drift = 0;
    m_common_hold = 0;
    m_steer = 0;
    m_recentre = 0;
    m_gain_hold = 0;
    m_comp = 0;
    m_kp_comp = 0;
    m_kp = 7;
    m_ki = 0;
    m_pd_prev = 0;
    m_pd_prev_valid = 0;
    m_search = 1;
    m_quiet_beats = 0;
    m_big_average = 0;
    m_big_prev = 0;
    m_pd_average = 0;
    m_lock_thresh = 0;
    m_dwell = 0;
    m_unlock_dwell = 0;
    m_lock = 0;
  endtask

  function automatic int big_errors();
    int count = 0;
    if (!pd_valid) return 0;
    for (int k = 0; k < K; k++) begin
      if (pd[k].err > 8 || pd[k].err < -8) count++;
    end
    return count;
  endfunction

  // One beat, from the inputs seen at the rising edge
  task automatic model_beat();
    bit track_now;
    longint pd_now;
    longint total;
    longint integ_next;
    longint base_next;
    longint drift_next;
    longint steer_next;
    bit recentre_next;
    bit quiet;
    bit leave_search;
    bit released;
    bit loss;
    longint magnitude;
    bit below;
    bit above;
    released = !m_search;
    track_now = cdr_run && signal_detect && !soft_reset && !m_recentre;
    pd_now = detector();
    if (m_tracking) begin
      total = m_base + scale(pd_now, KP_LEFT - (m_kp > 7 ? 7 : m_kp), 0);
    end else begin
      total = longint'(common_step) + m_steer;
    end

    // Distance from the common phase over the last edge, and the steering and recentring
    drift_next = m_drift + m_step - m_common_hold;
    if (drift_next > DRIFT_LIMIT) drift_next = DRIFT_LIMIT;
    if (drift_next < -DRIFT_LIMIT) drift_next = -DRIFT_LIMIT;
    steer_next = freq_valid ? clamp(-(m_drift >>> 3), STEP_ONE) : 0;
    if (!freq_valid) recentre_next = 0;
    else if (m_recentre) recentre_next = !(m_drift < HOME && m_drift > -HOME);
    else recentre_next = m_tracking && (m_drift > GUARD || m_drift < -GUARD);

    m_step = clamp(total, STEP_LIMIT);
    m_phase = (m_phase + m_step) & ((64'sd1 << (PI_W + STEP_FRAC)) - 1);

    // Acquisition: the integrator is held at F alone until the large-error rate has been low
    // for 128 beats. These tests keep F valid and the errors small, so no other trial is taken.
    quiet = (m_big_average >> 5) < (K + 7) / 8;
    leave_search = 0;
    if (m_search && m_tracking && track_now && m_pd_prev_valid && quiet &&
        m_quiet_beats == 127) begin
      leave_search = 1;
    end

    // Lock filter thresholds of this beat, and a lock loss, which goes back to acquisition at
    // once with the integrator held at F alone
    magnitude = (m_pd_average < 0 ? -m_pd_average : m_pd_average) >>> 6;
    below = magnitude < ((longint'(m_lock_thresh) << (1 + LOG2K)) >> 4) && quiet && !m_search;
    above = magnitude > ((longint'(m_lock_thresh) << (2 + LOG2K)) >> 4) ||
        (m_big_average >> 5) >= 2 * ((K + 7) / 8);
    loss = m_tracking && track_now && m_pd_prev_valid && m_lock && above && m_unlock_dwell == 15;

    integ_next = m_integ;
    if (m_pd_prev_valid && !m_search) integ_next += scale(clamp(m_pd_prev, 16 * K), KI_LEFT, m_ki);
    if (m_tracking) integ_next -= longint'(transfer);
    integ_next = saturate_integ(integ_next);
    if (m_tracking && track_now && ((m_search && !leave_search) || loss)) integ_next = 0;
    if (soft_reset || (track_now && !m_tracking)) integ_next = 0;

    // F + Ip from the registers of the last beat less the gain-error correction, F alone at a
    // start or in soft reset
    if (soft_reset || (track_now && !m_tracking)) base_next = longint'(freq);
    else base_next = longint'(freq) + m_integ - m_kp_comp;

    // Lock filter: LOCK_DWELL beats in a row below the threshold lock, UNLOCK_DWELL beats in a
    // row above twice the threshold unlock
    if (!track_now || !m_tracking) begin
      m_pd_average = 0;
      m_dwell = 0;
      m_unlock_dwell = 0;
      m_lock = 0;
    end else if (m_pd_prev_valid) begin
      m_pd_average = m_pd_average + (((m_pd_prev <<< 6) - m_pd_average) >>> 6);
      if (!m_lock) begin
        m_unlock_dwell = 0;
        if (!below) m_dwell = 0;
        else if (m_dwell == 255) begin
          m_lock  = 1;
          m_dwell = 0;
        end else m_dwell++;
      end else begin
        m_dwell = 0;
        if (!above) m_unlock_dwell = 0;
        else if (m_unlock_dwell == 15) begin
          m_lock = 0;
          m_unlock_dwell = 0;
        end else m_unlock_dwell++;
      end
    end

    if (!track_now || !m_tracking) begin
      m_search = 1;
      m_quiet_beats = 0;
      m_big_average = K << 5;
    end else begin
      if (leave_search) begin
        m_search = 0;
        m_quiet_beats = 0;
      end else if (loss) begin
        m_search = 1;
        m_quiet_beats = 0;
      end else if (m_pd_prev_valid) begin
        if (!quiet) m_quiet_beats = 0;
        else if (m_quiet_beats < 127) m_quiet_beats++;
      end
      if (m_pd_prev_valid) m_big_average = m_big_average - ((m_big_average + 31) >> 5) + m_big_prev;
    end
    m_big_prev = big_errors();
    m_pd_prev_valid = pd_valid && m_tracking && track_now;
    m_pd_prev = pd_now - m_comp;
    m_kp_comp = clamp(scale(m_comp, KP_LEFT - (m_kp > 7 ? 7 : m_kp), 0), 8 * STEP_ONE);
    // The correction counts only on a released loop
    m_comp = released ? clamp((m_gain_hold * 154) >>> 8, 4 * K) : 0;
    m_gain_hold = gain_error();
    m_integ = integ_next;
    m_base = base_next;
    m_drift = drift_next;
    m_steer = steer_next;
    m_recentre = recentre_next;
    m_common_hold = longint'(common_step);
    m_kp = int'(kp_shift);
    m_ki = int'(ki_shift);
    m_lock_thresh = int'(lock_thresh);
    m_tracking = track_now;
  endtask

  task automatic compare(string where);
    checks++;
    if (longint'(step) != m_step || longint'(integrator) != m_integ || tracking != m_tracking ||
        pi_code != PI_W'(m_phase >> STEP_FRAC) || cdr_lock != m_lock) begin
      errors++;
      if (errors < 10) begin
        $display({"ERROR %s t=%0t: step %0d/%0d integ %0d/%0d tracking %0d/%0d code %0d/%0d",
                  " lock %0d/%0d"}, where, $time, step, m_step, integrator, m_integ, tracking,
                   m_tracking, pi_code, PI_W'(m_phase >> STEP_FRAC), cdr_lock, m_lock);
      end
    end
  endtask

  // Detector inputs: small errors keep the loop quiet, large ones do not
  task automatic drive_pd(int max_err);
    pd_valid = (next_random() % 16) != 0;
    for (int k = 0; k < K; k++) begin
      pd[k].level = 2'(next_random());
      pd[k].level_prev = 2'(next_random());
      pd[k].err = ERR_W'(random_range(-max_err, max_err));
      pd[k].err_prev = ERR_W'(random_range(-max_err, max_err));
      pd[k].value = EQ_W'(next_random());
      pd[k].x_sign = MAX_TAPS'(next_random());
    end
  endtask

  task automatic tick(string where);
    @(posedge clk);
    if (!rst_n) model_reset();
    else model_beat();
    #1;
    compare(where);
  endtask

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("ERROR: watchdog");
    $display("TEST FAILED");
    $fatal(1);
  end

  // Random traffic with the model
  task automatic random_phase(int beats, bit reset_mid);
    for (int i = 0; i < beats; i++) begin
      @(negedge clk);
      drive_pd(8);
      if (i % 97 == 0) begin
        kp_shift = 4'(random_range(2, 15));
        ki_shift = 4'(random_range(6, 14));
      end
      freq = STEP_W'(random_range(-3 * 65536, 3 * 65536));
      freq_valid = 1'b1;
      transfer = STEP_W'(random_range(-256, 256));
      // Mostly within the limit, sometimes far outside it to exercise the clamp
      common_step = STEP_W'((next_random() % 8 == 0) ? random_range(
                            -32 * 65536 + 1, 32 * 65536 - 1) : random_range(-4 * 65536, 4 * 65536));
      if (i % 301 == 0) cdr_run = (next_random() % 4) != 0;
      if (i % 211 == 0) signal_detect = (next_random() % 6) != 0;
      if (i % 157 == 0) soft_reset = (next_random() % 5) == 0;
      if (reset_mid && i == beats / 2) rst_n = 1'b0;
      if (reset_mid && i == beats / 2 + 3) rst_n = 1'b1;
      tick("random");
    end
    soft_reset = 1'b0;
  endtask

  // Accumulator and common step through a long soft reset
  task automatic soft_reset_phase();
    longint start_phase;
    longint moved;
    @(negedge clk);
    cdr_run = 1'b1;
    signal_detect = 1'b1;
    soft_reset = 1'b1;
    freq_valid = 1'b0;
    common_step = STEP_W'(3 * 65536 + 12345);
    tick("soft reset");
    start_phase = m_phase;
    moved = 0;
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      drive_pd(100);
      tick("soft reset");
      moved += longint'(common_step);
      if (tracking || cdr_lock || integrator != '0) begin
        errors++;
        $display("ERROR: lane tracks or holds its integrator in soft reset");
      end
    end
    if (((start_phase + moved) & ((64'sd1 << (PI_W + STEP_FRAC)) - 1)) != m_phase) begin
      errors++;
      $display("ERROR: accumulator did not follow the common step in soft reset");
    end
    soft_reset = 1'b0;
  endtask

  // With F valid a lane that does not track is steered onto the common phase at one code per
  // beat at most, and then follows the common step exactly
  task automatic steer_phase();
    longint start;
    int beats;
    @(negedge clk);
    cdr_run = 1'b0;
    soft_reset = 1'b0;
    freq_valid = 1'b1;
    transfer = '0;
    common_step = STEP_W'(-2 * 65536 - 777);
    tick("steer");
    start = m_drift < 0 ? -m_drift : m_drift;
    beats = 0;
    while ((m_drift >= STEP_ONE || m_drift <= -STEP_ONE) && beats < 300000) begin
      @(negedge clk);
      drive_pd(100);
      tick("steer");
      beats++;
    end
    $display("steered %0d codes onto the common phase in %0d beats", start >>> STEP_FRAC, beats);
    checks++;
    if (longint'(beats) > (start >>> STEP_FRAC) + 64) begin
      errors++;
      $display("ERROR: steering slower than one code per beat");
    end
    repeat (100) begin
      @(negedge clk);
      drive_pd(100);
      tick("steer");
    end
    for (int i = 0; i < 500; i++) begin
      @(negedge clk);
      drive_pd(100);
      common_step = STEP_W'(random_range(-4 * 65536, 4 * 65536));
      tick("steer");
      checks++;
      if (m_drift < 0 || m_drift > 7 || step != common_step) begin
        errors++;
        if (errors < 10) $display("ERROR: a steered lane left the common phase (%0d)", m_drift);
      end
    end
  endtask

  // A tracking lane pushed away from the common phase stops tracking at the guard, is steered
  // back and starts again
  task automatic guard_phase();
    longint worst = 0;
    int drops = 0;
    int restarts = 0;
    bit was_tracking;
    @(negedge clk);
    common_step = '0;
    freq = '0;
    freq_valid = 1'b1;
    kp_shift = 4'd4;
    ki_shift = 4'd10;
    cdr_run = 1'b1;
    signal_detect = 1'b1;
    tick("guard");
    was_tracking = tracking;
    for (int i = 0; i < 6000; i++) begin
      @(negedge clk);
      pd_valid = 1'b1;
      for (int k = 0; k < K; k++) begin
        pd[k].err = 40;
        pd[k].err_prev = 0;
        pd[k].level_prev = 2'd3;
        pd[k].level = 2'(next_random());
      end
      tick("guard");
      if ((m_drift < 0 ? -m_drift : m_drift) > worst) worst = m_drift < 0 ? -m_drift : m_drift;
      if (was_tracking && !tracking) drops++;
      if (!was_tracking && tracking) restarts++;
      was_tracking = tracking;
    end
    $display("guard: %0d drops, %0d restarts, furthest %0d codes", drops, restarts,
             worst >>> STEP_FRAC);
    checks++;
    if (drops < 2 || restarts < 2 || worst > GUARD + 16 * STEP_ONE) begin
      errors++;
      $display("ERROR: guard did not hold the tracking lane near the common phase");
    end
  endtask

  // Acquisition without F: the integrator steps through the trial frequencies while the
  // large-error rate stays high
  task automatic acquisition_phase();
    longint expected_trials[7] = '{0, 1, -1, 2, -2, 3, -3};
    int trial = 0;
    int valid_beats = 0;

    @(negedge clk);
    cdr_run = 1'b0;
    freq_valid = 1'b0;
    freq = '0;
    transfer = '0;
    @(negedge clk);
    cdr_run = 1'b1;
    signal_detect = 1'b1;
    @(posedge clk);
    #1;
    for (int i = 0; i < 8 * TRIAL_BEATS + 16; i++) begin
      @(negedge clk);
      drive_pd(120);
      pd_valid = 1'b1;
      @(posedge clk);
      #1;
      checks++;
      valid_beats++;
      if (integrator != INTEG_W'(expected_trials[trial%7] * STEP_ONE)) begin
        trial++;
        if (integrator != INTEG_W'(expected_trials[trial%7] * STEP_ONE) ||
            valid_beats < TRIAL_BEATS - 1 || valid_beats > TRIAL_BEATS + 2) begin
          errors++;
          $display("ERROR: integrator %0d after %0d beats of trial %0d", integrator, valid_beats,
                   trial - 1);
        end
        valid_beats = 0;
      end
    end
    if (trial < 7) begin
      errors++;
      $display("ERROR: acquisition did not step through the trials");
    end
    if (cdr_lock) begin
      errors++;
      $display("ERROR: locked on a slipping detector");
    end
  endtask

  // Lock with a quiet detector, loss with a steady offset
  task automatic lock_phase();
    int lock_beat = -1;
    int loss_beat = -1;
    @(negedge clk);
    cdr_run = 1'b0;
    freq = '0;
    freq_valid = 1'b1;
    common_step = '0;
    signal_detect = 1'b1;
    soft_reset = 1'b0;
    @(negedge clk);
    cdr_run = 1'b1;
    for (int i = 0; i < 1000 && lock_beat < 0; i++) begin
      @(negedge clk);
      pd_valid = 1'b1;
      for (int k = 0; k < K; k++) begin
        pd[k].err = ERR_W'(random_range(-2, 2));
        pd[k].err_prev = ERR_W'(random_range(-2, 2));
        pd[k].level = 2'(next_random());
        pd[k].level_prev = 2'(next_random());
      end
      @(posedge clk);
      #1;
      if (cdr_lock) lock_beat = i;
    end
    // Errors of +6 against the previous level and 0 against the current one give a steady
    // detector offset of about 6 * 16 * 2 per beat
    for (int i = 0; i < 1000 && loss_beat < 0; i++) begin
      @(negedge clk);
      for (int k = 0; k < K; k++) begin
        pd[k].err = 6;
        pd[k].err_prev = 0;
        pd[k].level_prev = 2'd3;
      end
      @(posedge clk);
      #1;
      if (!cdr_lock) loss_beat = i;
    end
    $display("lock after %0d beats, loss after %0d beats", lock_beat, loss_beat);
    checks++;
    if (lock_beat < 430 || lock_beat > 520) begin
      errors++;
      $display("ERROR: lock time outside 430 to 520 beats");
    end
    if (loss_beat < 16 || loss_beat > 200) begin
      errors++;
      $display("ERROR: lock loss outside 16 to 200 beats");
    end
  endtask

  // Integrator at both limits with the largest transfers of either sign, against the model
  task automatic saturation_phase(bit upward);
    int at_limit = 0;
    @(negedge clk);
    cdr_run = 1'b0;
    freq = '0;
    freq_valid = 1'b1;
    common_step = '0;
    transfer = '0;
    signal_detect = 1'b1;
    soft_reset = 1'b0;
    kp_shift = 4'd4;
    ki_shift = 4'd6;
    tick("saturation");
    @(negedge clk);
    cdr_run = 1'b1;
    tick("saturation");
    for (int i = 0; i < 3000; i++) begin
      @(negedge clk);
      pd_valid = 1'b1;
      // A steady detector of 24 per position drives the integrator to the limit, and then a
      // small one of either sign holds it within a transfer of the limit
      if (i == 1000) ki_shift = 4'd14;
      for (int k = 0; k < K; k++) begin
        pd[k].err = (i < 1000) ? 8'sd8 : ERR_W'(random_range(-1, 1));
        pd[k].err_prev = 0;
        pd[k].level_prev = upward ? 2'd3 : 2'd0;
        pd[k].level = 2'(next_random());
      end
      transfer = STEP_W'(random_range(-256, 256));
      if (next_random() % 4 == 0)
        transfer = (next_random() % 2 == 0) ? STEP_W'(256) : -STEP_W'(256);
      tick("saturation");
      if (integrator == INTEG_W'(upward ? INTEG_LIMIT - 1 : -INTEG_LIMIT)) at_limit++;
    end
    $display("saturation %0s: %0d beats at the limit", upward ? "up" : "down", at_limit);
    checks++;
    if (at_limit < 100) begin
      errors++;
      $display("ERROR: the integrator did not reach its limit");
    end
    transfer = '0;
  endtask

  // A lock loss holds the frequency that the loop had and acquires again: F alone when F is
  // valid, otherwise the integrator of the last locked and quiet beat. The detector stays
  // reversed after the loss, and the integrator must not follow it.
  task automatic lock_loss_phase(bit with_f);
    int lock_beat = -1;
    int loss_beat = -1;
    int relock_beat = -1;
    longint settled;
    longint held;
    longint moved;
    longint bound;
    int next_trial;
    @(negedge clk);
    cdr_run = 1'b0;
    freq = with_f ? STEP_W'(98304) : '0;
    freq_valid = with_f;
    common_step = freq;
    transfer = '0;
    signal_detect = 1'b1;
    soft_reset = 1'b0;
    kp_shift = 4'd4;
    ki_shift = 4'd10;
    @(negedge clk);
    cdr_run = 1'b1;

    // Quiet detector with a small bias, so that the integrator has left zero by the lock
    for (int i = 0; i < 2000 && lock_beat < 0; i++) begin
      @(negedge clk);
      pd_valid = 1'b1;
      for (int k = 0; k < K; k++) begin
        pd[k].err = (k < 2) ? 8'sd2 : ERR_W'(random_range(-1, 1));
        pd[k].err_prev = (k < 2) ? 8'sd0 : ERR_W'(random_range(-1, 1));
        pd[k].level_prev = (k < 2) ? 2'd3 : 2'(next_random());
        pd[k].level = 2'(next_random());
      end
      @(posedge clk);
      #1;
      if (cdr_lock) lock_beat = i;
    end
    repeat (100) begin
      @(negedge clk);
      @(posedge clk);
      #1;
    end
    settled = longint'(integrator);

    // Reversed detector with large errors: the lock drops within the unlock dwell. Without F
    // it stays reversed past the held trial, after which the next trial (+1 code) follows.
    held = 0;
    moved = 0;
    next_trial = -1;
    for (int i = 0; i < (with_f ? 400 : 1200); i++) begin
      @(negedge clk);
      for (int k = 0; k < K; k++) begin
        pd[k].err = 12;
        pd[k].err_prev = 0;
        pd[k].level_prev = 2'd3;
      end
      @(posedge clk);
      #1;
      if (loss_beat < 0 && !cdr_lock) begin
        loss_beat = i;
      end else if (loss_beat >= 0 && i == loss_beat + 1) begin
        held = longint'(integrator);
      end else if (loss_beat >= 0 && longint'(integrator) == STEP_ONE && next_trial < 0) begin
        next_trial = i - loss_beat;
      end else if (loss_beat >= 0 && i > loss_beat + 1 && next_trial < 0) begin
        if ((longint'(integrator) - held) > moved) moved = longint'(integrator) - held;
        if ((held - longint'(integrator)) > moved) moved = held - longint'(integrator);
      end
    end

    // Quiet again: the lane acquires and locks again
    for (int i = 0; i < 2000 && relock_beat < 0; i++) begin
      @(negedge clk);
      for (int k = 0; k < K; k++) begin
        pd[k].err = ERR_W'(random_range(-1, 1));
        pd[k].err_prev = ERR_W'(random_range(-1, 1));
        pd[k].level_prev = 2'(next_random());
        pd[k].level = 2'(next_random());
      end
      @(posedge clk);
      #1;
      if (cdr_lock) relock_beat = i;
    end

    // Sixteen beats of the reversed detector's integral term, (16/K) * 36K * 2^(14 - KI), bound
    // the drift before the lock filter's average leaves the lock threshold
    bound = 16 * (16 * 36 * (64'sd1 << (14 - 10)));
    $display(
        "lock loss with F %0s: lock after %0d beats, integrator %0d, loss after %0d beats, held %0d, moved %0d after the loss, next trial after %0d beats, lock again after %0d beats",
        with_f ? "valid" : "not valid", lock_beat, settled, loss_beat, held, moved, next_trial,
        relock_beat);
    checks++;
    if (lock_beat < 0 || loss_beat < 0 || relock_beat < 0) begin
      errors++;
      $display("ERROR: no lock, no lock loss or no lock again");
    end
    if (moved != 0) begin
      errors++;
      $display("ERROR: the integrator ran on the reversed detector after the lock loss");
    end
    if (with_f && held != 0) begin
      errors++;
      $display("ERROR: the integrator did not hold F alone after the lock loss");
    end
    if (!with_f && (next_trial < TRIAL_BEATS || next_trial > TRIAL_BEATS + 4)) begin
      errors++;
      $display("ERROR: the held trial after the lock loss lasted %0d beats", next_trial);
    end
    if (!with_f && (held - settled > bound || settled - held > bound)) begin
      errors++;
      $display("ERROR: held integrator %0d too far from %0d before the reversal", held, settled);
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng_state ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    random_phase(20000, 1'b1);
    soft_reset_phase();
    random_phase(5000, 1'b0);
    steer_phase();
    guard_phase();
    steer_phase();
    saturation_phase(1'b1);
    saturation_phase(1'b0);
    lock_phase();
    lock_loss_phase(1'b1);
    lock_loss_phase(1'b0);
    acquisition_phase();
    // Reset in mid-traffic, then an access in the first beat after it
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (pi_code != '0 || step != '0 || integrator != '0) begin
      errors++;
      $display("ERROR: reset did not clear the accumulator");
    end
    rst_n = 1'b1;
    freq_valid = 1'b1;
    model_reset();
    tick("first beat after reset");
    random_phase(3000, 1'b0);
    $display("checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 20000) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
