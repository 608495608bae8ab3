// Lane clock recovery: Mueller-Muller phase detector, second-order loop filter, the one clamp
// on the phase step, the phase accumulator and the lock detector.
// The detector sum, the proportional term, the clamp and the accumulation share one stage, and
// F + Ip is registered a beat ahead so it is only an addend there. The gains count per 16
// detector positions, so the loop gain does not change with K.
// A lane that does not track moves by the common step and is steered back onto the common
// phase, and a tracking lane that drifts too far from it stops tracking until it is back.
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

    output logic        [               ajr_pkg::PI_W-1:0] pi_code,
    output logic signed [             ajr_pkg::STEP_W-1:0] step,
    output logic signed [            ajr_pkg::INTEG_W-1:0] integrator,
    output logic                                           tracking,
    output logic                                           cdr_lock,
    output logic signed [ajr_pkg::ERR_W+4+$clog2(CFG.K):0] detector
);

  import ajr_pkg::*;

  localparam int unsigned K = CFG.K;
  localparam int unsigned LOG2K = $clog2(K);

  // Detector widths
  localparam int unsigned TERM_W = ERR_W + 3;
  localparam int unsigned POS_W = TERM_W + 1;
  localparam int unsigned PD_W = POS_W + LOG2K;

  // Loop filter scaling per 16 positions: the proportional term is
  // PD * 16/K * 2^(KP_BASE - kp_shift) step LSB and the integral term PD * 16/K * 2^(KI_BASE -
  // ki_shift). K is a power of two, so 16/K folds into the shifts.
  localparam int unsigned KP_BASE = 12;
  localparam int unsigned KI_BASE = 14;
  localparam int unsigned KP_LEFT = KP_BASE + 4 - LOG2K;
  localparam int unsigned KI_LEFT = KI_BASE + 4 - LOG2K;
  localparam int unsigned KP_W = PD_W + KP_LEFT + 1;
  localparam int unsigned KI_W = PD_W + KI_LEFT + 2;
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

  // Distance from the common phase, saturating at 2^17 codes. A lane that does not track is
  // steered by an eighth of it per beat, at most one code. A tracking lane further than
  // GUARD_CODES stops tracking until it is back within HOME_CODES.
  localparam int unsigned DRIFT_W = STEP_FRAC + 18;
  localparam logic signed [DRIFT_W-1:0] DRIFT_MAX = {1'b0, {(DRIFT_W - 1) {1'b1}}};
  localparam int unsigned STEER_SHIFT = 3;
  localparam logic signed [STEP_W-1:0] STEER_MAX = STEP_W'(1 << STEP_FRAC);
  localparam longint GUARD_CODES = 1536;
  localparam longint HOME_CODES = 32;
  localparam logic signed [DRIFT_W-1:0] GUARD = DRIFT_W'(GUARD_CODES << STEP_FRAC);
  localparam logic signed [DRIFT_W-1:0] HOME = DRIFT_W'(HOME_CODES << STEP_FRAC);

  // Lock detector: the detector sum is averaged over about 2^LOCK_FILTER_SHIFT beats and
  // compared with lock_thresh * 2^LOCK_SCALE. Lock needs LOCK_DWELL beats in a row under the
  // threshold, and it is lost after UNLOCK_DWELL beats in a row over twice the threshold.
  localparam int unsigned LOCK_FILTER_SHIFT = 6;
  localparam int unsigned LOCK_SCALE = 1;
  localparam int unsigned LOCK_DWELL = 256;
  localparam int unsigned UNLOCK_DWELL = 16;
  localparam int unsigned AVG_W = PD_W + LOCK_FILTER_SHIFT + 2;
  localparam int unsigned MAG_W = AVG_W - LOCK_FILTER_SHIFT;
  localparam int unsigned THRESH_W = 8 + LOCK_SCALE + LOG2K + 2;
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

  function automatic logic signed [INTEG_W-1:0] trial_frequency(input logic [TRIAL_W-1:0] index);
    logic signed [INTEG_W-1:0] magnitude;
    magnitude = INTEG_W'((32'(index) + 1) / 2) <<< STEP_FRAC;
    return index[0] ? magnitude : -magnitude;
  endfunction

  // Configuration from the register block
  // KP above KP_MAX acts as KP_MAX, so the variable part of the proportional shift is three
  // bits and the rest is fixed
  localparam int unsigned KP_MAX = 7;
  localparam int unsigned SHIFT_W = $clog2(KP_LEFT + 1);
  localparam int unsigned FINE_W = $clog2(KP_MAX + 1);

  logic [SHIFT_W-1:0] up_shift;
  logic [FINE_W-1:0] fine_shift;
  logic [7:0] lock_thresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_shift <= SHIFT_W'(KP_LEFT - KP_MAX);
      fine_shift <= '0;
      lock_thresh_q <= '0;
    end else begin
      up_shift <= (32'(kp_shift) >= KP_MAX) ? SHIFT_W'(KP_LEFT - KP_MAX) :
          SHIFT_W'(KP_LEFT - 32'(kp_shift));
      fine_shift <= (32'(kp_shift) >= KP_MAX) ? '0 : FINE_W'(KP_MAX - 32'(kp_shift));
      lock_thresh_q <= lock_thresh;
    end
  end

  // Detector sum. Each term v·err, with v the level value -3, -1, +1 or +3, is written as
  // ±err on the inner levels and ±(err + 2·err) on the outer ones, and a negative term as the
  // complement of its parts plus a one for each. All parts go into one flat sum, which
  // synthesis builds as a single carry-save tree with one carry chain.
  localparam int unsigned TERMS = 2 * K;
  localparam int unsigned PARTS = 3 * TERMS;

  logic signed [ERR_W-1:0] term_err[TERMS];
  logic [1:0] term_level[TERMS];
  logic term_subtract[TERMS];
  logic [PD_W-1:0] parts[PARTS];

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

  // The first part's one fills the empty low bit of the doubled part, and the doubled part's
  // one is a part of its own
  always_comb begin
    for (int t = 0; t < TERMS; t++) begin
      logic [PD_W-1:0] value;
      logic [PD_W-1:0] mask;
      logic negative;
      logic outer;
      value = PD_W'(term_err[t]);
      negative = term_level[t][1] == term_subtract[t];
      outer = term_level[t][1] == term_level[t][0];
      mask = {PD_W{negative}};
      parts[3*t] = value ^ mask;
      parts[3*t+1] = outer ? (((value ^ mask) << 1) | PD_W'(negative)) : PD_W'(negative);
      parts[3*t+2] = outer ? (PD_W'(negative) << 1) : '0;
    end
  end

  // The detector sum is reduced by hand to two carry-save rows, two bits wider than the sum so
  // that the clamp compares below can be taken from the rows without a carry chain of their own
  localparam int unsigned CS_W = PD_W + 2;

  function automatic int unsigned rows_after(int unsigned rows, int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned levels_to_two(int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    for (int unsigned level = 0; level < 64; level++) begin
      if (count > 2) begin
        count  = 2 * (count / 3) + count % 3;
        levels = levels + 1;
      end
    end
    return levels;
  endfunction

  localparam int unsigned CS_LEVELS = levels_to_two(PARTS);

  // The sums behind the detector are written out as prefix adders. Written as sums, they were
  // built as ripple chains that took a third of the beat after the carry-save tree.
  localparam int unsigned FAST_W = (ACC_W > CS_W) ? ACC_W : CS_W;

  function automatic logic [FAST_W-1:0] fast_sum(
      input logic [FAST_W-1:0] first, input logic [FAST_W-1:0] second, input logic carry_in);
    logic [FAST_W-1:0] half;
    logic [FAST_W-1:0] g;
    logic [FAST_W-1:0] p;
    half = first ^ second;
    g = first & second;
    g[0] = g[0] | (half[0] & carry_in);
    p = half;
    for (int distance = 1; distance < FAST_W; distance = 2 * distance) begin
      for (int position = FAST_W - 1; position >= distance; position--) begin
        g[position] = g[position] | (p[position] & g[position-distance]);
        p[position] = p[position] & p[position-distance];
      end
    end
    return half ^ {g[FAST_W-2:0], carry_in};
  endfunction

  logic [CS_W-1:0] pd_save;
  logic [CS_W-1:0] pd_carry;

  for (genvar level = 0; level <= CS_LEVELS; level++) begin : g_cs_level
    localparam int unsigned ROWS = rows_after(PARTS, level);

    logic [CS_W-1:0] rows[ROWS];

    if (level == 0) begin : g_leaf
      for (genvar part = 0; part < PARTS; part++) begin : g_part
        assign rows[part] = CS_W'($signed(parts[part]));
      end
    end else begin : g_node
      localparam int unsigned ABOVE = rows_after(PARTS, level - 1);
      localparam int unsigned GROUPS = ABOVE / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [CS_W-1:0] a;
        logic [CS_W-1:0] b;
        logic [CS_W-1:0] c;

        assign a = g_cs_level[level-1].rows[3*group];
        assign b = g_cs_level[level-1].rows[3*group+1];
        assign c = g_cs_level[level-1].rows[3*group+2];
        assign rows[2*group] = a ^ b ^ c;
        assign rows[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar rest = 0; rest < ABOVE % 3; rest++) begin : g_rest
        assign rows[2*GROUPS+rest] = g_cs_level[level-1].rows[3*GROUPS+rest];
      end
    end
  end

  assign pd_save  = g_cs_level[CS_LEVELS].rows[0];
  assign pd_carry = g_cs_level[CS_LEVELS].rows[1];

  // Distance from the common phase. The step register and the held common step are the two
  // increments of the last edge, so the distance is exact and one beat late.
  logic signed [STEP_W-1:0] common_hold;
  logic signed [DRIFT_W-1:0] drift;
  logic signed [DRIFT_W:0] drift_sum;
  logic signed [DRIFT_W-1:0] steer_raw;
  logic signed [STEP_W-1:0] steer_next;
  logic signed [STEP_W-1:0] steer;
  logic drift_far;
  logic drift_home;
  logic recentre;

  assign drift_sum  = (DRIFT_W + 1)'(drift) + (DRIFT_W + 1)'(step) - (DRIFT_W + 1)'(common_hold);
  assign steer_raw  = -(drift >>> STEER_SHIFT);
  assign drift_far  = drift > GUARD || drift < -GUARD;
  assign drift_home = drift < HOME && drift > -HOME;

  always_comb begin
    if (!freq_valid) begin
      steer_next = '0;
    end else if (steer_raw > DRIFT_W'(STEER_MAX)) begin
      steer_next = STEER_MAX;
    end else if (steer_raw < -DRIFT_W'(STEER_MAX)) begin
      steer_next = -STEER_MAX;
    end else begin
      steer_next = STEP_W'(steer_raw);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      common_hold <= '0;
      drift <= '0;
      steer <= '0;
    end else begin
      common_hold <= common_step;
      steer <= steer_next;
      if (drift_sum > (DRIFT_W + 1)'(DRIFT_MAX)) begin
        drift <= DRIFT_MAX;
      end else if (drift_sum < -(DRIFT_W + 1)'(DRIFT_MAX)) begin
        drift <= -DRIFT_MAX;
      end else begin
        drift <= DRIFT_W'(drift_sum);
      end
    end
  end

  // Recentring holds a lane out of tracking. It applies only while F is valid, because before
  // that the common phase follows a lane that is still acquiring.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recentre <= 1'b0;
    end else if (!freq_valid) begin
      recentre <= 1'b0;
    end else if (recentre) begin
      recentre <= !drift_home;
    end else begin
      recentre <= tracking && drift_far;
    end
  end

  // Tracking state
  logic track_now;

  assign track_now = cdr_run && signal_detect && !soft_reset && !recentre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else begin
      tracking <= track_now;
    end
  end

  // Total step. The proportional term is PD·2^m with m = KP_LEFT - kp_shift (a larger
  // kp_shift acts as KP_LEFT). We shift the two carry-save rows of the detector sum by m and
  // add F + Ip (and the phase, for the phase) in one carry chain. The clamp compares the
  // detector sum with the room left by F + Ip scaled down by 2^m, which is ready before the
  // detector.
  logic signed [BASE_W-1:0] base;
  logic signed [TOTAL_W-1:0] room_up;
  logic signed [TOTAL_W-1:0] room_down;
  logic signed [STEP_W-1:0] idle_step;
  logic signed [TOTAL_W-1:0] limit_up;
  logic signed [TOTAL_W-1:0] lift_down;
  logic signed [STEP_W-1:0] step_next;
  logic over;
  logic under;

  assign idle_step = common_step + steer;

  // The common step also enters late, so the idle clamp compares it with the limits less the
  // registered steering term
  logic signed [TOTAL_W-1:0] idle_up;
  logic signed [TOTAL_W-1:0] idle_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_up   <= TOTAL_MAX;
      idle_down <= TOTAL_MIN;
    end else begin
      idle_up   <= TOTAL_MAX - TOTAL_W'(steer_next);
      idle_down <= TOTAL_MIN - TOTAL_W'(steer_next);
    end
  end

  assign limit_up = room_up >>> up_shift;

  // Clamp compares on the carry-save rows. The limits are held to just outside the range of
  // the detector sum, which leaves the answer as it is, and over is the sign of PD + ~limit_up,
  // under the sign of PD + lift_down scaled down by 2^m. A third row is added without carries, and the sign is
  // the top bits of the rows and the carry into them, which is a compare of the low bits.
  localparam logic signed [TOTAL_W-1:0] PD_TOP = TOTAL_W'((1 << (PD_W - 1)) - 1);
  localparam logic signed [TOTAL_W-1:0] PD_BOTTOM = -TOTAL_W'(1 << (PD_W - 1));

  logic signed [CS_W-1:0] limit_up_held;
  logic signed [CS_W-1:0] lift_held;
  logic [CS_W-1:0] up_row;
  logic [CS_W-1:0] down_row;
  logic over_pd;
  logic under_pd;

  function automatic logic sum_negative(input logic [CS_W-1:0] first, input logic [CS_W-1:0] second,
                                        input logic [CS_W-1:0] third);
    logic [  CS_W-1:0] save;
    logic [  CS_W-1:0] carry;
    logic [FAST_W-1:0] low_sum;
    save = first ^ second ^ third;
    carry = ((first & second) | (first & third) | (second & third)) << 1;
    low_sum = fast_sum(FAST_W'(save[CS_W-2:0]), FAST_W'(carry[CS_W-2:0]), 1'b0);
    return save[CS_W-1] ^ carry[CS_W-1] ^ low_sum[CS_W-1];
  endfunction

  always_comb begin
    if (limit_up > PD_TOP) begin
      limit_up_held = CS_W'(PD_TOP);
    end else if (limit_up < PD_BOTTOM - 1) begin
      limit_up_held = CS_W'(PD_BOTTOM - 1);
    end else begin
      limit_up_held = CS_W'(limit_up);
    end
    if ((lift_down >>> up_shift) > -PD_BOTTOM) begin
      lift_held = CS_W'(-PD_BOTTOM);
    end else if ((lift_down >>> up_shift) < PD_BOTTOM) begin
      lift_held = CS_W'(PD_BOTTOM);
    end else begin
      lift_held = CS_W'(lift_down >>> up_shift);
    end
  end

  assign up_row   = ~limit_up_held;
  assign down_row = lift_held;
  assign over_pd  = !sum_negative(pd_save, pd_carry, up_row);
  assign under_pd = sum_negative(pd_save, pd_carry, down_row);

  always_comb begin
    if (!tracking) begin
      over  = TOTAL_W'(common_step) > idle_up;
      under = TOTAL_W'(common_step) < idle_down;
    end else if (!pd_valid) begin
      over  = room_up < 0;
      under = room_down > 0;
    end else begin
      over  = over_pd;
      under = under_pd;
    end
  end

  // The two carry-save rows shifted by m. Their sum is PD modulo 2^CS_W, and at least
  // KP_LEFT - KP_MAX bits of a shifted row fall off the top of the accumulator, so the shifted
  // rows sum to PD·2^m modulo the accumulator. One tree then serves the clamp, the phase, the
  // step and the integral path, which keeps the load on the detector's bits low.
  logic [ACC_W-1:0] save_shifted;
  logic [ACC_W-1:0] carry_shifted;

  assign save_shifted  = (ACC_W'(pd_save) << (KP_LEFT - KP_MAX)) << fine_shift;
  assign carry_shifted = (ACC_W'(pd_carry) << (KP_LEFT - KP_MAX)) << fine_shift;

  // Phase accumulator
  logic [ ACC_W-1:0] phase;
  logic [ ACC_W-1:0] phase_next;
  logic [ ACC_W-1:0] base_bits;
  logic [ ACC_W-1:0] phase_base;
  logic [ ACC_W-1:0] phase_sum;
  logic [ ACC_W-1:0] step_sum;
  logic [ ACC_W-1:0] phase_track;
  logic [STEP_W-1:0] step_track;
  logic [ ACC_W-1:0] phase_max;
  logic [ ACC_W-1:0] phase_min;

  assign base_bits  = ACC_W'(base);

  // The accumulator and F + Ip are both registers, so their sum is ready long before the
  // detector's rows, which then meet it in a single carry-save level
  assign phase_base = phase + base_bits;

  always_comb begin
    logic [ACC_W-1:0] phase_save;
    logic [ACC_W-1:0] phase_carry;
    logic [ACC_W-1:0] step_save;
    logic [ACC_W-1:0] step_carry;
    phase_save = phase_base ^ save_shifted ^ carry_shifted;
    phase_carry = ((phase_base & save_shifted) | (phase_base & carry_shifted) |
                   (save_shifted & carry_shifted)) << 1;
    step_save = base_bits ^ save_shifted ^ carry_shifted;
    step_carry = ((base_bits & save_shifted) | (base_bits & carry_shifted) |
                  (save_shifted & carry_shifted)) << 1;
    phase_sum = ACC_W'(fast_sum(FAST_W'(phase_save), FAST_W'(phase_carry), 1'b0));
    step_sum = ACC_W'(fast_sum(FAST_W'(step_save), FAST_W'(step_carry), 1'b0));
  end

  always_comb begin
    if (!tracking) begin
      phase_track = phase + ACC_W'(common_step) + ACC_W'(steer);
      step_track  = idle_step;
    end else if (!pd_valid) begin
      phase_track = phase_base;
      step_track  = STEP_W'(base_bits);
    end else begin
      phase_track = phase_sum;
      step_track  = STEP_W'(step_sum);
    end
  end

  // The clamped phases move the code alone. Written as 6-bit sums of the code, they are not
  // taken for the accumulator's own sum, which synthesis otherwise shared with them by
  // selecting its operands, and that put the clamp compares in front of the carry chain.
  assign phase_max = {phase[ACC_W-1:STEP_FRAC] + PI_W'(STEP_LIMIT_CODES), phase[STEP_FRAC-1:0]};
  assign phase_min = {phase[ACC_W-1:STEP_FRAC] - PI_W'(STEP_LIMIT_CODES), phase[STEP_FRAC-1:0]};
  assign pi_code   = phase[ACC_W-1:STEP_FRAC];

  always_comb begin
    if (over) begin
      phase_next = phase_max;
      step_next  = STEP_MAX;
    end else if (under) begin
      phase_next = phase_min;
      step_next  = STEP_MIN;
    end else begin
      phase_next = phase_track;
      step_next  = step_track;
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

  // Acquisition state, declared here because it gates the gain error below
  typedef enum logic {
    ACQ_SEARCH,
    ACQ_TRACK
  } acq_e;

  acq_e acq;

  // Gain error. With the 1+αD target a signal that is g times the slicer levels gives the
  // detector a mean of (g - 1)·α·L·E[a²] per position, which pulls the phase whenever the AGC
  // wanders, while Σ v(d)·err has the mean (g - 1)·L·E[a²]. We subtract α times the latter, a
  // beat late and at the default α, from the detector. The gain error moves over tens of beats,
  // so the delay costs nothing, and the correction stays off the loop stage.
  // The correction is held at zero until the integrator is released. Far from the eye centre
  // the decisions are wrong, so Σ v(d)·err no longer measures the gain, and near -0.35 UI it
  // cancels the detector's pull and holds a lane that has no offset or jitter to move it.
  localparam int unsigned GAIN_PARTS = 3 * K;
  localparam int unsigned COMP_W = PD_W + 9;

  logic [PD_W-1:0] gain_parts[GAIN_PARTS];
  logic signed [PD_W-1:0] gain_sum;
  logic signed [PD_W-1:0] gain_hold;
  logic signed [COMP_W-1:0] comp_product;
  logic signed [PD_W-1:0] comp;
  logic signed [KP_W-1:0] kp_comp_wide;
  logic signed [STEP_W+1:0] kp_comp;

  // The correction of the proportional path is held within 8 codes per beat
  localparam logic signed [KP_W-1:0] COMP_LIMIT = KP_W'(8 << STEP_FRAC);

  // The correction itself is held within 64 per 16 positions, about twice the offset of the
  // default channel's equalized main cursor. With the slicer's early model the decisions stay
  // right far from the eye centre, where G measures the main cursor's fall rather than the
  // gain, and an unheld correction then adds to the pull of a quarter-UI excursion until the
  // integrator overshoots the step.
  localparam logic signed [COMP_W-1:0] GAIN_LIMIT = COMP_W'(4 * K);
  logic signed [COMP_W-1:0] comp_scaled;

  assign comp_scaled  = comp_product >>> 8;

  assign kp_comp_wide = KP_W'(comp) <<< up_shift;

  always_comb begin
    for (int k = 0; k < K; k++) begin
      logic [PD_W-1:0] value;
      logic [PD_W-1:0] mask;
      logic negative;
      logic outer;
      value = PD_W'(pd[k].err);
      negative = !pd[k].level[1];
      outer = pd[k].level[1] == pd[k].level[0];
      mask = {PD_W{negative}};
      gain_parts[3*k] = value ^ mask;
      gain_parts[3*k+1] = outer ? (((value ^ mask) << 1) | PD_W'(negative)) : PD_W'(negative);
      gain_parts[3*k+2] = outer ? (PD_W'(negative) << 1) : '0;
    end
  end

  always_comb begin
    gain_sum = '0;
    for (int part = 0; part < GAIN_PARTS; part++) begin
      gain_sum = gain_sum + gain_parts[part];
    end
  end

  assign comp_product = COMP_W'(gain_hold) * COMP_W'(ALPHA_DEFAULT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_hold <= '0;
      comp <= '0;
      kp_comp <= '0;
    end else begin
      gain_hold <= pd_valid ? gain_sum : '0;
      if (acq != ACQ_TRACK) begin
        comp <= '0;
      end else if (comp_scaled > GAIN_LIMIT) begin
        comp <= PD_W'(GAIN_LIMIT);
      end else if (comp_scaled < -GAIN_LIMIT) begin
        comp <= -PD_W'(GAIN_LIMIT);
      end else begin
        comp <= PD_W'(comp_scaled);
      end
      if (kp_comp_wide > COMP_LIMIT) begin
        kp_comp <= (STEP_W + 2)'(COMP_LIMIT);
      end else if (kp_comp_wide < -COMP_LIMIT) begin
        kp_comp <= -(STEP_W + 2)'(COMP_LIMIT);
      end else begin
        kp_comp <= (STEP_W + 2)'(kp_comp_wide);
      end
    end
  end

  // Registered detector for the integrator and the lock filter, with the gain error taken out
  logic signed [PD_W:0] pd_hold;
  logic signed [PD_W:0] pd_hold_next;
  logic [COUNT_W-1:0] big_hold;
  logic pd_hold_valid;

  // The rows hold the detector sum exactly, so the correction is taken off them in one sum
  logic [CS_W-1:0] comp_row;
  logic [CS_W-1:0] hold_save;
  logic [CS_W-1:0] hold_carry;

  assign comp_row = ~CS_W'(comp);
  assign hold_save = pd_save ^ pd_carry ^ comp_row;
  assign hold_carry = ((pd_save & pd_carry) | (pd_save & comp_row) | (pd_carry & comp_row)) << 1;
  assign pd_hold_next = (PD_W + 1)'(fast_sum(FAST_W'(hold_save), FAST_W'(hold_carry), 1'b1));

  // The integrator takes at most 256 per 16 positions of the detector per beat. Far from the eye
  // centre the pulse models keep the detector pulling at up to 400, and a quarter-UI step then
  // gave the integrator enough frequency to carry the lane a quarter UI past the centre. Near
  // the lock point the mean stays well inside the limit.
  localparam logic signed [PD_W:0] INTEG_INPUT_LIMIT = (PD_W + 1)'(16 * K);
  logic signed [PD_W:0] pd_integ;

  always_comb begin
    if (pd_hold_next > INTEG_INPUT_LIMIT) begin
      pd_integ = INTEG_INPUT_LIMIT;
    end else if (pd_hold_next < -INTEG_INPUT_LIMIT) begin
      pd_integ = -INTEG_INPUT_LIMIT;
    end else begin
      pd_integ = pd_hold_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_hold_valid <= 1'b0;
      pd_hold <= '0;
      big_hold <= '0;
    end else begin
      pd_hold_valid <= pd_valid && tracking && track_now;
      pd_hold <= pd_hold_next;
      big_hold <= big_count;
    end
  end

  assign detector = pd_hold;

  // Acquisition. A lane starts with its integrator held at a trial frequency (F alone when F
  // is valid) while the proportional path pulls the phase in, because the detector's mean over
  // a slipping phase is not zero and an integrator running through slips is dragged off by it.
  // QUIET_BEATS quiet beats in a row release the integrator. Without F a trial that stays noisy
  // for TRIAL_BEATS is replaced by the next one, and so is a released loop that is noisy and
  // unlocked at the end of its own TRIAL_BEATS.
  // A lock loss goes back to acquisition in the same beat. Past the detector's stable range the
  // mean detector sum has the wrong sign, and an integrator left running on it walks the lane
  // by several UI. The search then holds F alone, or without F the last integrator value seen
  // while locked and quiet, for one trial before the trials start again.
  acq_e acq_next;
  logic [TRIAL_W-1:0] trial;
  logic [TRIAL_W-1:0] trial_next;
  logic [TRIAL_W-1:0] trial_after;
  logic [TRIAL_BEATS_W-1:0] trial_beats;
  logic [QUIET_W-1:0] quiet_beats;
  logic trial_end;
  logic quiet;
  logic lock_loss;
  logic below;
  logic resume;
  logic resume_next;
  logic signed [INTEG_W-1:0] integ_good;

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
    end else if (lock_loss) begin
      acq_next   = ACQ_SEARCH;
      trial_next = '0;
    end else if (trial_end && !quiet && !cdr_lock) begin
      acq_next   = ACQ_SEARCH;
      trial_next = trial_after;
    end
  end

  // Held frequency after a lock loss
  always_comb begin
    if (!track_now || !tracking || freq_valid) begin
      resume_next = 1'b0;
    end else if (lock_loss) begin
      resume_next = 1'b1;
    end else if (acq == ACQ_SEARCH && (acq_next == ACQ_TRACK || trial_end)) begin
      resume_next = 1'b0;
    end else begin
      resume_next = resume;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume <= 1'b0;
      integ_good <= '0;
    end else begin
      resume <= resume_next;
      if (!track_now || !tracking) begin
        integ_good <= '0;
      end else if (pd_hold_valid && cdr_lock && below) begin
        integ_good <= integrator;
      end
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
      if (acq_next != acq || trial_next != trial || resume_next != resume || !tracking) begin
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

  // Integral term. It is shifted here, from the setting as it enters, because the integrator's
  // own stage has no room for the shifter, and it is loaded as zero in a beat that the integrator
  // does not take it, so that the integrator's sum starts from registers alone. It is the same
  // term as a shift of the registered and limited detector by the registered setting, gated by
  // the registered detector valid and acquisition state.
  logic signed [KI_W-1:0] ki_term;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ki_term <= '0;
    end else if (pd_valid && tracking && track_now && acq_next == ACQ_TRACK) begin
      ki_term <= (KI_W'(pd_integ) <<< KI_LEFT) >>> ki_shift;
    end else begin
      ki_term <= '0;
    end
  end

  // Integrator. The transfer comes from the frequency unit late in the beat, but it is never
  // larger than TRANSFER_LIMIT, so the sum of the registers is formed first and the transfer
  // only enters the low bits. The upper bits select that sum's upper part, one more or one less,
  // and saturation is decided from the sum's distance to each limit against the transfer. Only
  // the integrator's own bits are formed this way, as saturation covers the rest.
  localparam int unsigned TRANSFER_LIMIT = 1 << (STEP_FRAC - 8);
  localparam int unsigned LOW_W = $clog2(TRANSFER_LIMIT) + 2;
  localparam int unsigned HIGH_W = INTEG_W - LOW_W;
  localparam int unsigned NEAR_W = LOW_W + 2;
  localparam logic signed [STEP_W-1:0] TRANSFER_MAX = STEP_W'(TRANSFER_LIMIT);
  localparam logic signed [INTEG_SUM_W-1:0] SUM_MAX = INTEG_SUM_W'(INTEG_MAX);
  localparam logic signed [INTEG_SUM_W-1:0] SUM_MIN = INTEG_SUM_W'(INTEG_MIN);
  localparam logic signed [INTEG_SUM_W-1:0] SUM_TRANSFER = INTEG_SUM_W'(TRANSFER_LIMIT);

  logic signed [INTEG_SUM_W-1:0] partial;
  logic signed [STEP_W-1:0] transfer_used;
  logic [LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_same;
  logic [HIGH_W-1:0] high_up;
  logic [HIGH_W-1:0] high_down;
  logic [HIGH_W-1:0] high_next;
  logic signed [INTEG_W-1:0] integ_sum;
  logic signed [INTEG_W-1:0] integ_next;
  logic far_over;
  logic far_under;
  logic near_over;
  logic near_under;
  logic signed [NEAR_W-1:0] room_over;
  logic signed [NEAR_W-1:0] room_under;
  logic integ_over;
  logic integ_under;

  assign partial = INTEG_SUM_W'(integrator) + INTEG_SUM_W'(ki_term);

  assign transfer_used = tracking ? transfer : '0;

  // Partial sum minus the transfer: the low bits add the complement and a one, and the
  // transfer's sign and the carry out of the low bits move the upper part by -1, 0 or +1
  assign low_sum = {1'b0, partial[LOW_W-1:0]} + {1'b0, ~transfer_used[LOW_W-1:0]} + (LOW_W + 1)'(1);
  assign high_same = partial[INTEG_W-1:LOW_W];
  assign high_up = high_same + HIGH_W'(1);
  assign high_down = high_same - HIGH_W'(1);

  always_comb begin
    case ({
      transfer_used[STEP_W-1], low_sum[LOW_W]
    })
      2'b00:   high_next = high_down;
      2'b11:   high_next = high_up;
      default: high_next = high_same;
    endcase
  end

  assign integ_sum = {high_next, low_sum[LOW_W-1:0]};

  // Saturation. Beyond the transfer limit of either end the answer does not depend on the
  // transfer, and within it the distance to the limit is a short number.
  assign far_over = partial > SUM_MAX + SUM_TRANSFER;
  assign far_under = partial < SUM_MIN - SUM_TRANSFER;
  assign near_over = partial >= SUM_MAX - SUM_TRANSFER;
  assign near_under = partial <= SUM_MIN + SUM_TRANSFER;
  assign room_over = NEAR_W'(partial - SUM_MAX);
  assign room_under = NEAR_W'(partial - SUM_MIN);
  assign integ_over = far_over || (near_over && room_over > NEAR_W'(transfer_used));
  assign integ_under = far_under || (near_under && room_under < NEAR_W'(transfer_used));

  always_comb begin
    if (track_now && !tracking) begin
      integ_next = '0;
    end else if (acq_next == ACQ_SEARCH && tracking && track_now) begin
      integ_next = resume_next ? integ_good : trial_frequency(trial_next);
    end else if (integ_over) begin
      integ_next = INTEG_MAX;
    end else if (integ_under) begin
      integ_next = INTEG_MIN;
    end else begin
      integ_next = integ_sum;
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

  // F + Ip, a beat ahead, so the loop stage only adds it. A transfer that moves F and the
  // integrator at the same edge leaves the sum unchanged, and a start takes F at once, as the
  // integrator is cleared at the same edge. F arrives late in the beat, so it enters each sum
  // once, after the part from registers.
  // The start and the soft reset come late as well. Each sum is formed and registered twice,
  // with the offset and with F alone, and the registered start picks one of them in the loop
  // stage. Chosen before the register, they put the start in front of the carry chains, because
  // synthesis builds one chain for two sums of F that it sees chosen in the same beat.
  logic signed [BASE_W-1:0] base_offset;
  logic signed [TOTAL_W-1:0] up_offset;
  logic signed [TOTAL_W-1:0] down_offset;
  logic signed [TOTAL_W-1:0] lift_offset;
  logic signed [BASE_W-1:0] base_run;
  logic signed [TOTAL_W-1:0] room_up_run;
  logic signed [TOTAL_W-1:0] room_down_run;
  logic signed [TOTAL_W-1:0] lift_down_run;
  logic signed [BASE_W-1:0] base_start;
  logic signed [TOTAL_W-1:0] room_up_start;
  logic signed [TOTAL_W-1:0] room_down_start;
  logic signed [TOTAL_W-1:0] lift_down_start;
  logic base_clear;

  assign base_offset = BASE_W'(integrator) - BASE_W'(kp_comp);
  assign up_offset   = TOTAL_MAX - TOTAL_W'(base_offset);
  assign down_offset = TOTAL_MIN - TOTAL_W'(base_offset);
  assign lift_offset = TOTAL_MAX + TOTAL_W'(base_offset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_run <= '0;
      room_up_run <= TOTAL_MAX;
      room_down_run <= TOTAL_MIN;
      lift_down_run <= TOTAL_MAX;
      base_start <= '0;
      room_up_start <= TOTAL_MAX;
      room_down_start <= TOTAL_MIN;
      lift_down_start <= TOTAL_MAX;
      base_clear <= 1'b1;
    end else begin
      base_run <= BASE_W'(freq) + base_offset;
      room_up_run <= up_offset - TOTAL_W'(freq);
      room_down_run <= down_offset - TOTAL_W'(freq);
      lift_down_run <= lift_offset + TOTAL_W'(freq);
      base_start <= BASE_W'(freq);
      room_up_start <= TOTAL_MAX - TOTAL_W'(freq);
      room_down_start <= TOTAL_MIN - TOTAL_W'(freq);
      lift_down_start <= TOTAL_MAX + TOTAL_W'(freq);
      base_clear <= soft_reset || (track_now && !tracking);
    end
  end

  assign base = base_clear ? base_start : base_run;
  assign room_up = base_clear ? room_up_start : room_up_run;
  assign room_down = base_clear ? room_down_start : room_down_run;
  assign lift_down = base_clear ? lift_down_start : lift_down_run;

  // Lock filter
  logic signed [AVG_W-1:0] pd_average;
  logic signed [AVG_W-1:0] average_next;
  logic [MAG_W-1:0] magnitude;
  logic [THRESH_W-1:0] thresh_low;
  logic [THRESH_W-1:0] thresh_high;
  logic [BIG_AVG_W-1:0] big_average;
  logic [BIG_AVG_W-1:0] big_next;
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
  // The thresholds count per 16 positions, like the gains
  assign thresh_low = (THRESH_W'(lock_thresh_q) << (LOCK_SCALE + LOG2K)) >> 4;
  assign thresh_high = (THRESH_W'(lock_thresh_q) << (LOCK_SCALE + LOG2K + 1)) >> 4;
  assign quiet = 32'(big_average >> BIG_FILTER_SHIFT) < BIG_LIMIT;
  assign below = 32'(magnitude) < 32'(thresh_low) && quiet && acq == ACQ_TRACK;
  assign above = 32'(magnitude) > 32'(thresh_high) ||
      32'(big_average >> BIG_FILTER_SHIFT) >= 2 * BIG_LIMIT;
  assign lock_loss = pd_hold_valid && cdr_lock && above && 32'(unlock_dwell) == UNLOCK_DWELL - 1;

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
  initial begin
    assert (ACC_W <= CS_W + KP_LEFT - KP_MAX)
    else $error("carry-save rows too narrow for the shifted detector sum");
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) !tracking && steer == '0 &&
                   common_step >= STEP_MIN && common_step <= STEP_MAX |=> step == $past(
      common_step
  ));

  a_steer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) steer >= -STEER_MAX && steer <= STEER_MAX);

  a_steer_towards_common :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && steer != '0 |-> (steer > 0) == $past(
      drift < 0
  ));

  a_shift_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(up_shift) == KP_LEFT - KP_MAX + 32'(fine_shift));

  a_idle_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_up == TOTAL_MAX - TOTAL_W'(steer) && idle_down == TOTAL_MIN - TOTAL_W'(steer));

  a_room_matches_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_up == TOTAL_MAX - TOTAL_W'(base) && room_down == TOTAL_MIN - TOTAL_W'(base) &&
      lift_down == TOTAL_MAX + TOTAL_W'(base));

  a_recentre_stops_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) recentre |=> !tracking);

  a_lock_needs_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) cdr_lock |-> tracking);

  a_loss_holds_frequency :
  assert property (@(posedge clk) disable iff (!rst_n) track_now && tracking && lock_loss |=>
      acq == ACQ_SEARCH && integrator == ($past(
      freq_valid
  ) ? '0 : $past(
      integ_good
  )));

  a_transfer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer >= -TRANSFER_MAX && transfer <= TRANSFER_MAX);

  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n) track_now && !tracking |=> integrator == '0);
`endif

endmodule
