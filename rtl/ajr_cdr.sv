// Lane clock recovery: Mueller-Muller phase detector, second-order loop filter, the one clamp
// on the phase step, the phase accumulator and the lock detector.
// The detector sum, the proportional term, the clamp and the accumulation share one stage.
// F + Ip is registered a beat ahead so it is only an addend there, and the proportional sum is
// one flat carry-save sum of the position terms. The integrator and the lock filter work on the
// registered detector sum one beat later, off the loop's critical path.
// The accumulator is reset only by rst_n and moves every beat: by the lane's own step while it
// tracks and by the common step otherwise.
module ajr_cdr #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input logic clk,
    // The assertions use rst_n in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic soft_reset,

    input logic       cdr_run,
    input logic       signal_detect,
    input logic [3:0] kp_shift,
    input logic [3:0] ki_shift,
    input logic [7:0] lock_thresh,

    input logic                                       pd_valid,
    input ajr_pkg::ajr_pd_pos_t [          CFG.K-1:0] pd,
    input logic signed          [ajr_pkg::STEP_W-1:0] freq,
    input logic                                       freq_valid,
    input logic signed          [ajr_pkg::STEP_W-1:0] common_step,
    input logic signed          [ajr_pkg::STEP_W-1:0] transfer,

    output logic        [   ajr_pkg::PI_W-1:0] pi_code,
    output logic signed [ ajr_pkg::STEP_W-1:0] step,
    output logic signed [ajr_pkg::INTEG_W-1:0] integrator,
    output logic                               tracking,
    output logic                               cdr_lock
);

  import ajr_pkg::*;

  localparam int unsigned K = CFG.K;

  // Detector widths
  localparam int unsigned TERM_W = ERR_W + 3;
  localparam int unsigned POS_W = TERM_W + 1;
  localparam int unsigned PD_W = POS_W + $clog2(K);

  // Loop filter scaling: the proportional term is 1.5 * PD * 2^(KP_BASE - kp_shift) step LSB
  // and the integral term PD * 2^(KI_BASE - ki_shift). Above 16 positions the bases drop with
  // K, so that the gain settings mean the same loop in every build of 16 positions or more.
  localparam int unsigned K_SCALE = (K > 16) ? $clog2(K / 16) : 0;
  localparam int unsigned KP_BASE = 12 - K_SCALE;
  localparam int unsigned KI_BASE = 15 - K_SCALE;
  localparam int unsigned KP_W = PD_W + KP_BASE + 3;
  localparam int unsigned KI_W = PD_W + KI_BASE + 1;
  localparam int unsigned BASE_W = INTEG_W + 1;
  localparam int unsigned TOTAL_W = ((KP_W > BASE_W) ? KP_W : BASE_W) + 1;
  localparam int unsigned INTEG_SUM_W = ((KI_W > INTEG_W) ? KI_W : INTEG_W) + 2;

  localparam int unsigned STEP_LIMIT_CODES = 4;
  localparam logic signed [TOTAL_W-1:0] TOTAL_MAX = TOTAL_W'(STEP_LIMIT_CODES << STEP_FRAC);
  localparam logic signed [TOTAL_W-1:0] TOTAL_MIN = -TOTAL_MAX;
  localparam logic signed [STEP_W-1:0] STEP_MAX = STEP_W'(STEP_LIMIT_CODES << STEP_FRAC);
  localparam logic signed [STEP_W-1:0] STEP_MIN = -STEP_MAX;
  localparam logic signed [INTEG_W-1:0] INTEG_MAX = {1'b0, {(INTEG_W - 1) {1'b1}}};
  localparam logic signed [INTEG_W-1:0] INTEG_MIN = {1'b1, {(INTEG_W - 1) {1'b0}}};

  // Accumulator: integer code and fraction, wrapping modulo 64 codes
  localparam int unsigned ACC_W = PI_W + STEP_FRAC;

  // Lock detector: the detector sum is averaged over about 2^LOCK_FILTER_SHIFT beats and
  // compared with lock_thresh * 2^LOCK_SCALE. Lock needs LOCK_DWELL beats in a row under the
  // threshold, and it is lost after UNLOCK_DWELL beats in a row over twice the threshold.
  localparam int unsigned LOCK_FILTER_SHIFT = 6;
  localparam int unsigned LOCK_SCALE = 1;
  localparam int unsigned LOCK_DWELL = 256;
  localparam int unsigned UNLOCK_DWELL = 16;
  localparam int unsigned AVG_W = PD_W + LOCK_FILTER_SHIFT + 1;
  localparam int unsigned MAG_W = AVG_W - LOCK_FILTER_SHIFT;
  localparam int unsigned THRESH_W = 8 + LOCK_SCALE + 2;
  localparam int unsigned DWELL_W = $clog2(LOCK_DWELL + 1);

  // Large-error rate: positions per beat with |err| > BIG_ERR, averaged over about
  // 2^BIG_FILTER_SHIFT beats. Below BIG_LIMIT the loop counts as quiet, and twice that loses
  // lock.
  localparam logic signed [ERR_W-1:0] BIG_ERR = 8;
  localparam int unsigned COUNT_W = $clog2(K + 1);
  localparam int unsigned BIG_FILTER_SHIFT = 5;
  localparam int unsigned BIG_AVG_W = COUNT_W + BIG_FILTER_SHIFT + 1;
  localparam int unsigned BIG_LIMIT = (K + 7) / 8;

  // Acquisition trials: 0, +1, -1, +2, -2, +3, -3 codes per beat, TRIAL_BEATS each
  localparam int unsigned NUM_TRIALS = 7;
  localparam int unsigned TRIAL_W = 3;
  localparam int unsigned TRIAL_BEATS_W = 10;
  localparam int unsigned QUIET_BEATS = 128;
  localparam int unsigned QUIET_W = $clog2(QUIET_BEATS);
  localparam int unsigned UNLOCK_W = $clog2(UNLOCK_DWELL + 1);

  // Level value of a decision: -3, -1, +1, +3
  function automatic logic signed [TERM_W-1:0] level_term(input logic [1:0] level,
                                                          input logic signed [ERR_W-1:0] err);
    logic signed [TERM_W-1:0] wide;
    logic signed [TERM_W-1:0] triple;
    wide   = TERM_W'(err);
    triple = wide + (wide <<< 1);
    case (level)
      2'd0: level_term = -triple;
      2'd1: level_term = -wide;
      2'd2: level_term = wide;
      default: level_term = triple;
    endcase
  endfunction

  function automatic logic signed [INTEG_W-1:0] trial_frequency(input logic [TRIAL_W-1:0] index);
    logic signed [INTEG_W-1:0] magnitude;
    magnitude = INTEG_W'((32'(index) + 1) / 2) <<< STEP_FRAC;
    return index[0] ? magnitude : -magnitude;
  endfunction

  // Phase detector sum for the integrator and the lock filter
  logic signed [PD_W-1:0] pd_sum;

  always_comb begin
    pd_sum = '0;
    if (pd_valid) begin
      for (int k = 0; k < K; k++) begin
        pd_sum = pd_sum + PD_W'(level_term(pd[k].level_prev, pd[k].err)) -
            PD_W'(level_term(pd[k].level, pd[k].err_prev));
      end
    end
  end

  // Proportional sum. The loop takes three times the detector sum, because the best
  // proportional gain for the default channel lies halfway between two shifts. We form every
  // term 3·v·err as ±(err + err·2^j), with j = 3 on the outer levels and j = 1 on the inner
  // ones, and a negative term as the complement of both parts plus a one for each. All parts
  // then go into one flat sum, which synthesis builds as a single carry-save tree with one
  // carry chain. Neither the level multiple nor its negation needs a carry chain of its own.
  localparam int unsigned TRIPLE_W = PD_W + 2;
  localparam int unsigned TERMS = 2 * K;
  localparam int unsigned PARTS = 3 * TERMS;

  logic signed [ERR_W-1:0] term_err[TERMS];
  logic [1:0] term_level[TERMS];
  logic term_subtract[TERMS];
  logic [TRIPLE_W-1:0] parts[PARTS];
  logic signed [TRIPLE_W-1:0] pd_triple;

  always_comb begin
    for (int k = 0; k < K; k++) begin
      term_err[2*k] = pd[k].err;
      term_level[2*k] = pd[k].level_prev;
      term_subtract[2*k] = 1'b0;
      term_err[2*k+1] = pd[k].err_prev;
      term_level[2*k+1] = pd[k].level;
      term_subtract[2*k+1] = 1'b1;
    end
  end

  // The first part's one fills the empty low bit of the shifted part, and the shifted part's
  // one is a part of its own
  always_comb begin
    for (int t = 0; t < TERMS; t++) begin
      logic [TRIPLE_W-1:0] value;
      logic [TRIPLE_W-1:0] mask;
      logic negative;
      logic outer;
      value = TRIPLE_W'(term_err[t]);
      negative = term_level[t][1] == term_subtract[t];
      outer = term_level[t][1] == term_level[t][0];
      mask = {TRIPLE_W{negative}};
      parts[3*t] = value ^ mask;
      parts[3*t+1] = (outer ? ((value ^ mask) << 3) : ((value ^ mask) << 1)) | TRIPLE_W'(negative);
      parts[3*t+2] = outer ? (TRIPLE_W'(negative) << 3) : (TRIPLE_W'(negative) << 1);
    end
  end

  always_comb begin
    pd_triple = '0;
    for (int part = 0; part < PARTS; part++) begin
      pd_triple = pd_triple + parts[part];
    end
  end

  // Tracking state
  logic track_now;

  assign track_now = cdr_run && signal_detect && !soft_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else begin
      tracking <= track_now;
    end
  end

  // Total step
  logic signed [BASE_W-1:0] base;
  logic signed [KP_W-1:0] kp_term;
  logic signed [TOTAL_W-1:0] total;
  logic signed [STEP_W-1:0] step_next;

  // The valid gate acts on the shifted sum, so pd_valid does not fan out into the tree
  logic signed [KP_W-1:0] kp_shifted;

  assign kp_shifted = (KP_W'(pd_triple) <<< (KP_BASE - 1)) >>> kp_shift;
  assign kp_term = pd_valid ? kp_shifted : '0;
  assign total = tracking ? TOTAL_W'(base) + TOTAL_W'(kp_term) : TOTAL_W'(common_step);

  always_comb begin
    if (total > TOTAL_MAX) begin
      step_next = STEP_MAX;
    end else if (total < TOTAL_MIN) begin
      step_next = STEP_MIN;
    end else begin
      step_next = STEP_W'(total);
    end
  end

  // Phase accumulator
  logic [ACC_W-1:0] phase;
  logic [ACC_W-1:0] phase_next;

  // The three candidate sums are formed beside the clamp's compare, so the clamp only selects
  // one of them. Without this the accumulation adds a carry chain after the clamp.
  logic [ACC_W-1:0] phase_total;
  logic [ACC_W-1:0] phase_max;
  logic [ACC_W-1:0] phase_min;

  assign phase_total = phase + ACC_W'(total);
  assign phase_max = phase + ACC_W'(STEP_MAX);
  assign phase_min = phase + ACC_W'(STEP_MIN);
  assign pi_code = phase[ACC_W-1:STEP_FRAC];

  always_comb begin
    if (total > TOTAL_MAX) begin
      phase_next = phase_max;
    end else if (total < TOTAL_MIN) begin
      phase_next = phase_min;
    end else begin
      phase_next = phase_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      step  <= '0;
    end else begin
      phase <= phase_next;
      step  <= step_next;
    end
  end

  // Large slicer errors: a position counts when its error exceeds a quarter of the default
  // level spacing
  logic [COUNT_W-1:0] big_count;

  always_comb begin
    big_count = '0;
    if (pd_valid) begin
      for (int k = 0; k < K; k++) begin
        if (pd[k].err > BIG_ERR || pd[k].err < -BIG_ERR) begin
          big_count = big_count + 1'b1;
        end
      end
    end
  end

  // Registered detector for the integrator and the lock filter
  logic signed [PD_W-1:0] pd_hold;
  logic [COUNT_W-1:0] big_hold;
  logic pd_hold_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_hold_valid <= 1'b0;
      pd_hold <= '0;
      big_hold <= '0;
    end else begin
      pd_hold_valid <= pd_valid && tracking && track_now;
      pd_hold <= pd_sum;
      big_hold <= big_count;
    end
  end

  // Acquisition. A lane starts with its integrator held at a trial frequency (F alone when F
  // is valid) while the proportional path pulls the phase in, because the detector's mean over
  // a slipping phase is not zero and an integrator running through slips is dragged off by it.
  // QUIET_BEATS quiet beats in a row release the integrator. Without F a trial that stays noisy
  // for TRIAL_BEATS is replaced by the next one, and so is a released loop that is noisy and
  // unlocked at the end of its own TRIAL_BEATS.
  typedef enum logic {
    ACQ_SEARCH,
    ACQ_TRACK
  } acq_e;

  acq_e acq;
  acq_e acq_next;
  logic [TRIAL_W-1:0] trial;
  logic [TRIAL_W-1:0] trial_next;
  logic [TRIAL_W-1:0] trial_after;
  logic [TRIAL_BEATS_W-1:0] trial_beats;
  logic [QUIET_W-1:0] quiet_beats;
  logic trial_end;
  logic quiet;

  assign trial_after = freq_valid ? '0 : ((32'(trial) == NUM_TRIALS - 1) ? '0 : trial + 1'b1);
  assign trial_end   = pd_hold_valid && trial_beats == '1;

  always_comb begin
    acq_next   = acq;
    trial_next = trial;
    if (!track_now || !tracking) begin
      acq_next   = ACQ_SEARCH;
      trial_next = '0;
    end else if (acq == ACQ_SEARCH && freq_valid) begin
      trial_next = '0;
      if (pd_hold_valid && quiet && 32'(quiet_beats) == QUIET_BEATS - 1) begin
        acq_next = ACQ_TRACK;
      end
    end else if (acq == ACQ_SEARCH) begin
      if (pd_hold_valid && quiet && 32'(quiet_beats) == QUIET_BEATS - 1) begin
        acq_next = ACQ_TRACK;
      end else if (trial_end) begin
        trial_next = trial_after;
      end
    end else if (trial_end && !quiet && !cdr_lock) begin
      acq_next   = ACQ_SEARCH;
      trial_next = trial_after;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq <= ACQ_SEARCH;
      trial <= '0;
      trial_beats <= '0;
      quiet_beats <= '0;
    end else begin
      acq   <= acq_next;
      trial <= trial_next;
      if (acq_next != acq || trial_next != trial || !tracking) begin
        trial_beats <= '0;
        quiet_beats <= '0;
      end else if (pd_hold_valid) begin
        trial_beats <= trial_beats + 1'b1;
        if (!quiet) begin
          quiet_beats <= '0;
        end else if (32'(quiet_beats) < QUIET_BEATS - 1) begin
          quiet_beats <= quiet_beats + 1'b1;
        end
      end
    end
  end

  // Integrator
  logic signed [KI_W-1:0] ki_term;
  logic signed [INTEG_SUM_W-1:0] integ_sum;
  logic signed [INTEG_W-1:0] integ_next;

  assign ki_term = (KI_W'(pd_hold) <<< KI_BASE) >>> ki_shift;

  always_comb begin
    integ_sum = INTEG_SUM_W'(integrator);
    if (pd_hold_valid && acq == ACQ_TRACK) begin
      integ_sum = integ_sum + INTEG_SUM_W'(ki_term);
    end
    if (tracking) begin
      integ_sum = integ_sum - INTEG_SUM_W'(transfer);
    end
    if (track_now && !tracking) begin
      integ_next = '0;
    end else if (acq_next == ACQ_SEARCH && tracking && track_now) begin
      integ_next = trial_frequency(trial_next);
    end else if (integ_sum > INTEG_SUM_W'(INTEG_MAX)) begin
      integ_next = INTEG_MAX;
    end else if (integ_sum < INTEG_SUM_W'(INTEG_MIN)) begin
      integ_next = INTEG_MIN;
    end else begin
      integ_next = INTEG_W'(integ_sum);
    end
  end

  // Every start clears the integrator, so a lane that starts while F is valid runs on F at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator <= '0;
    end else if (soft_reset) begin
      integrator <= '0;
    end else begin
      integrator <= integ_next;
    end
  end

  // F + Ip, a beat ahead. F is added to each candidate of the integrator beside its own
  // selection, so the saturation and the trial choice do not precede a second carry chain.
  logic signed [BASE_W-1:0] base_next;

  always_comb begin
    if (track_now && !tracking) begin
      base_next = BASE_W'(freq);
    end else if (acq_next == ACQ_SEARCH && tracking && track_now) begin
      base_next = BASE_W'(freq) + BASE_W'(trial_frequency(trial_next));
    end else if (integ_sum > INTEG_SUM_W'(INTEG_MAX)) begin
      base_next = BASE_W'(freq) + BASE_W'(INTEG_MAX);
    end else if (integ_sum < INTEG_SUM_W'(INTEG_MIN)) begin
      base_next = BASE_W'(freq) + BASE_W'(INTEG_MIN);
    end else begin
      base_next = BASE_W'(freq) + BASE_W'(integ_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= '0;
    end else if (soft_reset) begin
      base <= BASE_W'(freq);
    end else begin
      base <= base_next;
    end
  end

  // Lock filter
  logic signed [AVG_W-1:0] pd_average;
  logic signed [AVG_W-1:0] average_next;
  logic [MAG_W-1:0] magnitude;
  logic [THRESH_W-1:0] thresh_low;
  logic [THRESH_W-1:0] thresh_high;
  logic [BIG_AVG_W-1:0] big_average;
  logic [BIG_AVG_W-1:0] big_next;
  logic below;
  logic above;
  logic [DWELL_W-1:0] dwell;
  logic [UNLOCK_W-1:0] unlock_dwell;

  assign average_next = pd_average + (((AVG_W'(pd_hold) <<< LOCK_FILTER_SHIFT) - pd_average) >>>
      LOCK_FILTER_SHIFT);
  // The decay rounds up, so the average falls back to zero. Rounding down
  // leaves it one LSB short of the limit at K = 8, where a single large error
  // would then break every lock dwell.
  assign big_next = big_average - ((big_average + BIG_AVG_W'((1 << BIG_FILTER_SHIFT) - 1)) >>
      BIG_FILTER_SHIFT) + BIG_AVG_W'(big_hold);
  assign magnitude = MAG_W'(((pd_average < 0) ? -pd_average : pd_average) >>> LOCK_FILTER_SHIFT);
  assign thresh_low = THRESH_W'(lock_thresh) << LOCK_SCALE;
  assign thresh_high = THRESH_W'(lock_thresh) << (LOCK_SCALE + 1);
  assign quiet = 32'(big_average >> BIG_FILTER_SHIFT) < BIG_LIMIT;
  assign below = 32'(magnitude) < 32'(thresh_low) && quiet && acq == ACQ_TRACK;
  assign above = 32'(magnitude) > 32'(thresh_high) ||
      32'(big_average >> BIG_FILTER_SHIFT) >= 2 * BIG_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_average <= '0;
      big_average <= '0;
      dwell <= '0;
      unlock_dwell <= '0;
      cdr_lock <= 1'b0;
    end else if (!track_now || !tracking) begin
      pd_average <= '0;
      big_average <= BIG_AVG_W'(K) << BIG_FILTER_SHIFT;
      dwell <= '0;
      unlock_dwell <= '0;
      cdr_lock <= 1'b0;
    end else if (pd_hold_valid) begin
      pd_average  <= average_next;
      big_average <= big_next;
      if (!cdr_lock) begin
        unlock_dwell <= '0;
        if (!below) begin
          dwell <= '0;
        end else if (32'(dwell) == LOCK_DWELL - 1) begin
          cdr_lock <= 1'b1;
          dwell <= '0;
        end else begin
          dwell <= dwell + 1'b1;
        end
      end else begin
        dwell <= '0;
        if (!above) begin
          unlock_dwell <= '0;
        end else if (32'(unlock_dwell) == UNLOCK_DWELL - 1) begin
          cdr_lock <= 1'b0;
          unlock_dwell <= '0;
        end else begin
          unlock_dwell <= unlock_dwell + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  logic past_valid;

  function automatic logic code_move_ok(input logic [PI_W-1:0] current,
                                        input logic [PI_W-1:0] previous);
    logic signed [PI_W-1:0] move;
    move = PI_W'(current - previous);
    return move >= -4 && move <= 4;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  a_code_move :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> code_move_ok(
      pi_code, $past(pi_code)
  ));

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) step >= STEP_MIN && step <= STEP_MAX);

  a_idle_common :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking && common_step >= STEP_MIN &&
                   common_step <= STEP_MAX |=> step == $past(
      common_step
  ));

  a_lock_needs_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) cdr_lock |-> tracking);

  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n) track_now && !tracking |=> integrator == '0);
`endif

endmodule
