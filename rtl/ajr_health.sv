// Lane health monitor.
// We keep a windowed mean squared slicer error and watch signal detect, CDR
// lock and the bad-marker run, and declare the lane failed when any of them
// crosses its threshold once the lane is up. A lane counts as up from the first
// cycle its good state is high, or after a whole window of good health. A lane
// that is still acquiring is declared failed too when it is mapped and has
// gone acq_timeout beats without CDR lock. A failed lane clears after one more
// whole window of good health. Beside that, a fast quality detector drops
// quality_ok one cycle after a burst of large errors or a run of inner-only
// decisions, two cycles after the beat that closes the eye or takes the mean
// detector sum of a locked lane to the excursion limit, and three cycles after
// the beat that takes the error energy of a CDR-locked lane to its absolute
// limit, long before the slow checks could react. A drop of a
// marker-locked lane with CDR lock, other than a dead input, puts the lane in
// quality hold until its next good marker instead of restarting the hunt, and
// a lane held for quality_limit beats with CDR lock is declared failed.
module ajr_health #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    parameter type pd_pos_t = ajr_pkg::ajr_pd_pos_t
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                                           pd_valid,
    input pd_pos_t     [                       CFG.K-1:0] pd,
    input logic signed [ajr_pkg::ERR_W+4+$clog2(CFG.K):0] detector,

    input logic                      signal_detect,
    input logic                      cdr_lock,
    input logic                      marker_lock,
    input logic                      marker_lock_next,
    input logic                      good_marker,
    input logic                      bad_marker,
    input logic                      good,
    input logic                      mapped,
    input logic                      hold_failed,
    input logic [ajr_pkg::MSE_W-1:0] mse_thresh,
    input logic [               3:0] mse_window_log2,
    input logic [               7:0] burst_thresh,
    input logic [               3:0] bad_marker_thresh,
    input logic [               7:0] closed_thresh,
    input logic [               7:0] energy_limit,
    input logic [               7:0] excursion_limit,
    input logic [              15:0] acq_timeout,
    input logic [              15:0] quality_limit,

    output logic [ajr_pkg::MSE_W-1:0] mse,
    output logic                      quality_ok,
    output logic                      quality_restart,
    output logic                      quality_hold,
    output logic                      quality_alarm,
    output logic                      failed,
    output logic                      failed_event,
    output logic                      acq_failed,
    output logic                      quality_timeout
);

  import ajr_pkg::*;

  localparam int unsigned K_LOG2 = $clog2(CFG.K);
  localparam int unsigned SQUARE_W = 2 * ERR_W - 1;
  localparam int unsigned BEAT_SUM_W = SQUARE_W + K_LOG2;
  localparam int unsigned MAX_WINDOW_LOG2 = 15;
  localparam int unsigned ACC_W = BEAT_SUM_W + MAX_WINDOW_LOG2;
  localparam int unsigned WINDOW_CNT_W = MAX_WINDOW_LOG2;
  localparam int unsigned POS_CNT_W = $clog2(CFG.K + 1);
  localparam int unsigned BURST_BEATS = 4;
  // Cycles of quality_ok, the marker's own included, before a marker may end quality hold
  localparam int unsigned HOLD_QUIET = 128;
  localparam int unsigned HOLD_QUIET_W = $clog2(HOLD_QUIET);
  localparam int unsigned DEAD_BEATS = 3;

  // Closed eye: the squared errors of the last CLOSED_BEATS beats (at least 32 timing
  // positions in whole beats, and at least two beats) against the lane's own average of
  // about 256 beats, which is kept as 256 times the average beat sum and never taken below
  // CLOSED_FLOOR per position
  localparam int unsigned CLOSED_POSITIONS = 32;
  localparam int unsigned CLOSED_BEATS = (CFG.K >= CLOSED_POSITIONS / 2) ? 2 :
      (CLOSED_POSITIONS + CFG.K - 1) / CFG.K;
  localparam int unsigned AVG_SHIFT = 8;
  localparam int unsigned CLOSED_FLOOR = 8;
  localparam int unsigned AVG_W = BEAT_SUM_W + AVG_SHIFT;
  localparam int unsigned ENERGY_W = BEAT_SUM_W + $clog2(CLOSED_BEATS) + 2;
  localparam int unsigned LIMIT_W = 8 + BEAT_SUM_W + $clog2(CLOSED_BEATS + 1);

  // Half the spacing of the default levels (-48, -16, +16, +48)
  localparam int HALF_SPACING = (int'(LEVEL_DEFAULT[2]) - int'(LEVEL_DEFAULT[1])) / 2;

  // Error energy: eight beats and at least 128 errors, two errors per position
  localparam int unsigned ENERGY_SAMPLES_PER_BEAT = 2 * CFG.K;
  localparam int unsigned ENERGY_BEATS = (ENERGY_SAMPLES_PER_BEAT >= 16) ? 8 :
      (128 + ENERGY_SAMPLES_PER_BEAT - 1) / ENERGY_SAMPLES_PER_BEAT;
  localparam int unsigned ENERGY_SAMPLES = ENERGY_BEATS * ENERGY_SAMPLES_PER_BEAT;
  localparam int unsigned CLIP_SQUARE = HALF_SPACING * HALF_SPACING;
  localparam int unsigned CLIPPED_W = $clog2(CLIP_SQUARE + 1);
  localparam int unsigned CLIPPED_SUM_W = CLIPPED_W + $clog2(ENERGY_SAMPLES_PER_BEAT);
  localparam int unsigned WINDOW_ENERGY_W = 8 + $clog2(ENERGY_SAMPLES) + 1;

  // Phase excursion: clock recovery's corrected detector sum over the last EXCURSION_BEATS
  // beats, at least 128 positions
  localparam int unsigned DETECTOR_W = ERR_W + 5 + K_LOG2;
  localparam int unsigned EXCURSION_POSITIONS = 128;
  localparam int unsigned EXCURSION_BEATS = (EXCURSION_POSITIONS + CFG.K - 1) / CFG.K;
  localparam int unsigned EXCURSION_W = DETECTOR_W + $clog2(EXCURSION_BEATS) + 1;
  localparam int unsigned EXCURSION_SCALE = EXCURSION_BEATS * CFG.K;

  localparam logic [1:0] LEVEL_OUTER_LOW = 2'd0;
  localparam logic [1:0] LEVEL_OUTER_HIGH = 2'd3;

  typedef enum logic [1:0] {
    HEALTH_ACQUIRE = 2'd0,
    HEALTH_UP      = 2'd1,
    HEALTH_FAILED  = 2'd2
  } health_state_e;

  logic hold;
  assign hold = soft_reset;

  // Fast quality detector

  logic [POS_CNT_W-1:0] large_count;
  logic                 any_outer;
  logic                 burst_now;
  logic                 dead_now;
  logic                 closed_now;
  logic                 energy_now;
  logic                 excursion_now;

  always_comb begin
    large_count = '0;
    any_outer   = 1'b0;
    for (int k = 0; k < int'(CFG.K); k++) begin
      if (int'(pd[k].err) > HALF_SPACING || int'(pd[k].err) < -HALF_SPACING) begin
        large_count = large_count + POS_CNT_W'(1);
      end
      if (pd[k].level == LEVEL_OUTER_LOW || pd[k].level == LEVEL_OUTER_HIGH) begin
        any_outer = 1'b1;
      end
    end
  end

  // A zero threshold would count every beat as a burst, so it disables the check
  assign burst_now = pd_valid && (burst_thresh != '0) &&
                     ({{(8 - POS_CNT_W) {1'b0}}, large_count} >= burst_thresh);
  assign dead_now = pd_valid && !any_outer;

  logic [BURST_BEATS-2:0] burst_history;
  logic [ DEAD_BEATS-2:0] dead_history;
  logic                   dead_fire;
  logic                   quality_next;
  logic                   restart_next;
  logic                   hold_start;

  assign dead_fire = dead_now && (&dead_history);
  assign quality_next = !((burst_now && (&burst_history)) || dead_fire || closed_now || energy_now ||
                           excursion_now);

  // A dead input, or a drop of a lane without CDR lock or marker lock, restarts the hunt. Any
  // other drop keeps the lane's alignment and holds it erased.
  assign restart_next = dead_fire || (!quality_next && !(cdr_lock && marker_lock));
  assign hold_start = !quality_next && !restart_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_history <= '0;
      dead_history  <= '0;
      quality_ok    <= 1'b1;
    end else if (hold) begin
      burst_history <= '0;
      dead_history  <= '0;
      quality_ok    <= 1'b1;
    end else begin
      burst_history <= {burst_history[BURST_BEATS-3:0], burst_now};
      dead_history  <= {dead_history[DEAD_BEATS-3:0], dead_now};
      quality_ok    <= quality_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quality_restart <= 1'b0;
    end else if (hold) begin
      quality_restart <= 1'b0;
    end else begin
      quality_restart <= restart_next;
    end
  end

  // Quality hold
  // The hold starts with the drop and ends in the cycle that writes the next good marker at the
  // locked position with CDR lock, so that marker's beat leaves good. The beats written after
  // the marker hold ADC words from 41 cycles and more before it, so the marker must also come at
  // least HOLD_QUIET cycles after quality_ok was last low. A shorter wait let the tail of a
  // quarter-UI step, which the checks had flagged, out unflagged behind a marker that closely
  // followed the step. A fall of the marker lock ends the hold too: the lane then relocks as after
  // a restart, and its hunt must not count towards the quality limit.
  logic [HOLD_QUIET_W-1:0] quiet_run;
  logic                    held;
  logic                    hold_end;

  assign hold_end = good_marker && marker_lock && cdr_lock && quality_ok &&
                    (quiet_run == HOLD_QUIET_W'(HOLD_QUIET - 1));
  assign quality_hold = held && marker_lock && !hold_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_run <= '0;
    end else if (hold || !quality_ok) begin
      quiet_run <= '0;
    end else if (quiet_run != HOLD_QUIET_W'(HOLD_QUIET - 1)) begin
      quiet_run <= quiet_run + HOLD_QUIET_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (hold) begin
      held <= 1'b0;
    end else begin
      held <= hold_start || quality_hold;
    end
  end

  // The alarm seen by software (and by the lane's health towards frequency sharing) marks a
  // drop that took a marker-locked lane down, and holds until the lane leaves quality hold or
  // the marker lock rises again. The lock's rise ends it in the cycle the lock shows.
  logic marker_lock_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_lock_q <= 1'b0;
      quality_alarm <= 1'b0;
    end else if (hold) begin
      marker_lock_q <= 1'b0;
      quality_alarm <= 1'b0;
    end else begin
      marker_lock_q <= marker_lock_next;
      if (!quality_next && marker_lock) begin
        quality_alarm <= 1'b1;
      end else if ((marker_lock_next && !marker_lock_q) || (held && hold_end)) begin
        quality_alarm <= 1'b0;
      end
    end
  end

  // Squares of the slicer errors

  logic                           square_valid;
  logic [CFG.K-1:0][SQUARE_W-1:0] square;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
    end else if (hold) begin
      square_valid <= 1'b0;
    end else begin
      square_valid <= pd_valid;
    end
  end

  // The square of an ERR_W-bit value fits 2 * ERR_W - 1 bits unsigned
  function automatic logic [SQUARE_W-1:0] square_of(logic signed [ERR_W-1:0] err);
    logic [SQUARE_W-1:0] product;
    product = err * err;
    return product;
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < int'(CFG.K); k++) begin
      square[k] <= square_of(pd[k].err);
    end
  end

  // Sum over the beat

  logic [BEAT_SUM_W-1:0] beat_sum;
  logic [BEAT_SUM_W-1:0] beat_sum_next;

  always_comb begin
    beat_sum_next = '0;
    for (int k = 0; k < int'(CFG.K); k++) begin
      beat_sum_next = beat_sum_next + BEAT_SUM_W'(square[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sum <= '0;
    end else if (hold) begin
      beat_sum <= '0;
    end else begin
      beat_sum <= square_valid ? beat_sum_next : '0;
    end
  end

  // Closed eye. The energy is the sum of the last CLOSED_BEATS beat sums, and the check fires
  // when four times the energy reaches closed_thresh times the reference, which is
  // CLOSED_BEATS times the average beat sum (at least K times CLOSED_FLOOR). The limit is
  // formed a beat ahead from the registered average and holds all ones out of reset, so
  // nothing fires before it is formed. A zero threshold disables the check.

  logic [CLOSED_BEATS-2:0][BEAT_SUM_W-1:0] energy_history;
  logic [    ENERGY_W-1:0]                 energy;
  logic [       AVG_W-1:0]                 average;
  logic [  BEAT_SUM_W-1:0]                 reference;
  logic [     LIMIT_W-1:0]                 limit;

  always_comb begin
    energy = ENERGY_W'(beat_sum);
    for (int b = 0; b < int'(CLOSED_BEATS) - 1; b++) begin
      energy = energy + ENERGY_W'(energy_history[b]);
    end
  end

  logic closed_on;

  assign reference = (average[AVG_W-1:AVG_SHIFT] > BEAT_SUM_W'(CFG.K * CLOSED_FLOOR)) ?
      average[AVG_W-1:AVG_SHIFT] : BEAT_SUM_W'(CFG.K * CLOSED_FLOOR);
  // The enable is registered with the limit, so that a threshold written from zero is not
  // compared with the zero limit of the cycle before
  assign closed_now = closed_on && ((LIMIT_W'(energy) << 2) >= limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_history <= '0;
      average        <= '0;
      limit          <= '1;
      closed_on      <= 1'b0;
    end else if (hold) begin
      energy_history <= '0;
      average        <= '0;
      limit          <= '1;
      closed_on      <= 1'b0;
    end else begin
      closed_on <= (closed_thresh != '0);
      for (int b = int'(CLOSED_BEATS) - 2; b > 0; b--) begin
        energy_history[b] <= energy_history[b-1];
      end
      energy_history[0] <= beat_sum;
      average <= average + AVG_W'(beat_sum) - (average >> AVG_SHIFT);
      limit <= LIMIT_W'(closed_thresh) * LIMIT_W'(CLOSED_BEATS) * LIMIT_W'(reference);
    end
  end

  // Error energy. The errors of both symbols at every position, each magnitude clipped at half
  // a level spacing, are summed over the last ENERGY_BEATS beats and compared with
  // energy_limit per error. The limit is absolute rather than relative to the lane's own
  // average, so the check keeps its reach at the operating SNR, where that average is already
  // high. The clip stops one noisy outer-level symbol from counting more than a closed eye
  // would. The check runs only while the CDR is locked, so that acquisition is not held up. A
  // zero limit disables it. The position's own error reuses the MSE's square, which keeps the
  // load on the timing branch's output to one new square per position.

  logic [          CFG.K-1:0][    CLIPPED_W-1:0] previous_square;
  logic [  CLIPPED_SUM_W-1:0]                    clipped_sum;
  logic [  CLIPPED_SUM_W-1:0]                    clipped_sum_next;
  logic [   ENERGY_BEATS-2:0][CLIPPED_SUM_W-1:0] clipped_history;
  logic [WINDOW_ENERGY_W-1:0]                    window_energy;
  logic [WINDOW_ENERGY_W-1:0]                    window_energy_next;
  logic [WINDOW_ENERGY_W-1:0]                    energy_bound;

  function automatic logic [CLIPPED_W-1:0] clipped_square_of(logic signed [ERR_W-1:0] err);
    logic [ERR_W-1:0] magnitude;
    magnitude = err[ERR_W-1] ? ERR_W'(-err) : ERR_W'(err);
    if (magnitude > ERR_W'(HALF_SPACING)) begin
      magnitude = ERR_W'(HALF_SPACING);
    end
    return CLIPPED_W'(magnitude) * CLIPPED_W'(magnitude);
  endfunction

  function automatic logic [CLIPPED_W-1:0] clipped(logic [SQUARE_W-1:0] value);
    return (value > SQUARE_W'(CLIP_SQUARE)) ? CLIPPED_W'(CLIP_SQUARE) : CLIPPED_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < int'(CFG.K); k++) begin
      previous_square[k] <= clipped_square_of(pd[k].err_prev);
    end
  end

  always_comb begin
    clipped_sum_next = '0;
    for (int k = 0; k < int'(CFG.K); k++) begin
      clipped_sum_next = clipped_sum_next + CLIPPED_SUM_W'(clipped(square[k])) +
          CLIPPED_SUM_W'(previous_square[k]);
    end
  end

  always_comb begin
    window_energy_next = WINDOW_ENERGY_W'(clipped_sum);
    for (int b = 0; b < int'(ENERGY_BEATS) - 1; b++) begin
      window_energy_next = window_energy_next + WINDOW_ENERGY_W'(clipped_history[b]);
    end
  end

  assign energy_bound = WINDOW_ENERGY_W'(energy_limit) * WINDOW_ENERGY_W'(ENERGY_SAMPLES);
  assign energy_now   = cdr_lock && (energy_limit != '0) && (window_energy >= energy_bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clipped_sum     <= '0;
      clipped_history <= '0;
      window_energy   <= '0;
    end else if (hold) begin
      clipped_sum     <= '0;
      clipped_history <= '0;
      window_energy   <= '0;
    end else begin
      clipped_sum <= square_valid ? clipped_sum_next : '0;
      for (int b = int'(ENERGY_BEATS) - 2; b > 0; b--) begin
        clipped_history[b] <= clipped_history[b-1];
      end
      clipped_history[0] <= clipped_sum;
      window_energy <= window_energy_next;
    end
  end

  // Phase excursion. The detector sum that clock recovery registers, with its gain correction
  // taken out, is summed over the last EXCURSION_BEATS beats, and the check fires when the
  // magnitude reaches excursion_limit per 16 positions. The errors fold into half a level
  // spacing, so a lane sampling far off the eye centre can keep its error checks quiet while
  // the detector sum, which grows with the offset, already shows it. The check runs only on a
  // lane with CDR lock and marker lock, so every drop starts a quality hold. A zero limit
  // disables it.

  logic signed [     DETECTOR_W-1:0]                 detector_sample;
  logic        [EXCURSION_BEATS-1:0][DETECTOR_W-1:0] detector_history;
  logic signed [    EXCURSION_W-1:0]                 excursion_sum;
  logic signed [    EXCURSION_W+4:0]                 excursion_scaled;
  logic signed [    EXCURSION_W+4:0]                 excursion_bound;

  assign detector_sample = square_valid ? detector : '0;
  assign excursion_scaled = (EXCURSION_W + 5)'(excursion_sum) <<< 4;
  assign excursion_bound = (EXCURSION_W + 5)'(excursion_limit) * (EXCURSION_W + 5)'(EXCURSION_SCALE);
  assign excursion_now = cdr_lock && marker_lock && (excursion_limit != '0) &&
      (excursion_scaled >= excursion_bound || excursion_scaled <= -excursion_bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detector_history <= '0;
      excursion_sum    <= '0;
    end else if (hold) begin
      detector_history <= '0;
      excursion_sum    <= '0;
    end else begin
      detector_history <= {detector_history[EXCURSION_BEATS-2:0], detector_sample};
      excursion_sum <= excursion_sum + EXCURSION_W'(detector_sample) - EXCURSION_W'($signed(
          detector_history[EXCURSION_BEATS-1]
      ));
    end
  end

  // Window accumulation
  // A change of the window length restarts the window as the soft reset does, and the window
  // that was running is dropped without a compare. Its total would otherwise be divided by the
  // new length, which failed every lane when the window was shortened under traffic.

  logic [             3:0] window_log2_q;
  logic                    window_log2_known;
  logic                    window_restart;
  logic                    good_rise;
  logic [WINDOW_CNT_W-1:0] window_count;
  logic [WINDOW_CNT_W-1:0] window_last;
  logic                    window_end;
  logic [       ACC_W-1:0] accumulator;
  logic [       ACC_W-1:0] window_total;
  logic                    window_done;
  // Only the low MSE_W bits can be set, because the mean of squares is below 2^SQUARE_W
  // verilator lint_off UNUSEDSIGNAL
  logic [       ACC_W-1:0] mean_shifted;
  // verilator lint_on UNUSEDSIGNAL

  // The window also restarts when the lane comes up through its good state, so the first MSE
  // compared holds no beat from acquisition
  assign window_last = WINDOW_CNT_W'((32'd1 << mse_window_log2) - 32'd1);
  assign window_restart = (window_log2_known && (mse_window_log2 != window_log2_q)) || good_rise;
  assign window_end = !window_restart && (window_count >= window_last);
  assign window_total = accumulator + ACC_W'(beat_sum);
  assign mean_shifted = window_total >> (K_LOG2 + 32'(mse_window_log2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_log2_q     <= '0;
      window_log2_known <= 1'b0;
    end else begin
      window_log2_q     <= mse_window_log2;
      window_log2_known <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
      accumulator  <= '0;
      window_done  <= 1'b0;
      mse          <= '0;
    end else if (hold) begin
      window_count <= '0;
      accumulator  <= '0;
      window_done  <= 1'b0;
      mse          <= '0;
    end else if (window_restart) begin
      window_count <= '0;
      accumulator  <= '0;
      window_done  <= 1'b0;
    end else begin
      window_done <= window_end;
      if (window_end) begin
        window_count <= '0;
        accumulator  <= '0;
        mse          <= MSE_W'(mean_shifted);
      end else begin
        window_count <= window_count + WINDOW_CNT_W'(1);
        accumulator  <= window_total;
      end
    end
  end

  // Health over the window

  health_state_e state;
  logic          beat_healthy;
  logic          declare;
  logic          spoil;
  logic          window_healthy;
  logic          window_clean;

  assign beat_healthy = pd_valid && signal_detect && cdr_lock && (marker_lock || !mapped) &&
      !quality_hold;
  assign spoil = !beat_healthy || declare;

  // A window that saw the failure itself never counts towards recovery
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_healthy <= 1'b0;
      window_clean   <= 1'b0;
    end else if (hold) begin
      window_healthy <= 1'b0;
      window_clean   <= 1'b0;
    end else if (window_restart) begin
      window_healthy <= 1'b0;
    end else begin
      if (window_end) begin
        window_clean   <= window_healthy && !spoil;
        window_healthy <= 1'b1;
      end else if (spoil) begin
        window_healthy <= 1'b0;
      end
    end
  end

  // Bad-marker run

  logic [3:0] bad_run;
  logic       bad_run_hit;

  assign bad_run_hit = bad_marker && (bad_marker_thresh != '0) &&
                       ({1'b0, bad_run} + 5'd1 >= {1'b0, bad_marker_thresh});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_run <= '0;
    end else if (hold || good_marker) begin
      bad_run <= '0;
    end else if (bad_marker && bad_run != '1) begin
      bad_run <= bad_run + 4'd1;
    end
  end

  // Acquisition timeout: beats in a row without CDR lock while acquiring,
  // saturating. A zero timeout disables the check.

  logic [15:0] acq_count;
  logic        acq_expired;

  assign acq_expired = (state == HEALTH_ACQUIRE) && mapped && (acq_timeout != '0) &&
                       (acq_count >= acq_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_count <= '0;
    end else if (hold || cdr_lock || state != HEALTH_ACQUIRE) begin
      acq_count <= '0;
    end else if (acq_count != '1) begin
      acq_count <= acq_count + 16'd1;
    end
  end

  // Quality limit: beats in quality hold with CDR lock, saturating. The count clears once the
  // lane has stayed good from one good marker at its locked position to the next. A zero limit
  // disables the check.

  logic [15:0] quality_count;
  logic        good_run;
  logic        marker_at_lock;
  logic        quality_beat;
  logic        quality_expired;

  assign marker_at_lock = good_marker && marker_lock;
  assign quality_beat = quality_hold && cdr_lock;
  assign quality_expired = quality_beat && (state != HEALTH_FAILED) && (quality_limit != '0) &&
                           ({1'b0, quality_count} + 17'd1 >= {1'b0, quality_limit});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quality_count <= '0;
      good_run      <= 1'b0;
    end else if (hold) begin
      quality_count <= '0;
      good_run      <= 1'b0;
    end else begin
      good_run <= good && (marker_at_lock || good_run);
      if (good && marker_at_lock && good_run) begin
        quality_count <= '0;
      end else if (quality_beat && quality_count != '1) begin
        quality_count <= quality_count + 16'd1;
      end
    end
  end

  // Failure declaration
  // The crossbar passes an acquiring lane's data as soon as its good state is high, so the lane
  // counts as up from that cycle on. The MSE of a window that began while acquiring is left out.

  logic mse_high;
  logic up;
  logic cause;

  assign mse_high = window_done && (mse > mse_thresh);
  assign up = (state == HEALTH_UP) || ((state == HEALTH_ACQUIRE) && good);
  assign cause = ((state == HEALTH_UP) && mse_high) || !signal_detect || !cdr_lock || bad_run_hit;
  assign declare = (up && cause) || acq_expired || quality_expired;
  assign good_rise = (state == HEALTH_ACQUIRE) && good && !declare;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= HEALTH_ACQUIRE;
      failed_event    <= 1'b0;
      acq_failed      <= 1'b0;
      quality_timeout <= 1'b0;
    end else if (hold) begin
      state           <= HEALTH_ACQUIRE;
      failed_event    <= 1'b0;
      acq_failed      <= 1'b0;
      quality_timeout <= 1'b0;
    end else begin
      failed_event <= 1'b0;
      case (state)
        HEALTH_UP: begin
          if (declare) begin
            state           <= HEALTH_FAILED;
            failed_event    <= 1'b1;
            quality_timeout <= quality_expired;
          end
        end
        HEALTH_ACQUIRE: begin
          if (declare) begin
            state           <= HEALTH_FAILED;
            failed_event    <= 1'b1;
            acq_failed      <= acq_expired;
            quality_timeout <= quality_expired;
          end else if (good_rise || (window_done && window_clean && !mse_high)) begin
            state <= HEALTH_UP;
          end
        end
        HEALTH_FAILED: begin
          if (window_done && window_clean && !mse_high && !hold_failed) begin
            state           <= HEALTH_UP;
            acq_failed      <= 1'b0;
            quality_timeout <= 1'b0;
          end
        end
        default: state <= HEALTH_ACQUIRE;
      endcase
    end
  end

  assign failed = (state == HEALTH_FAILED);

`ifndef SYNTHESIS
  a_failed_event_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) failed_event |-> failed);

  a_failed_only_from_up :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(failed) |-> failed_event);

  a_recover_at_window :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      failed
  ) && !$past(
      hold
  ) |-> $past(
      window_done
  ));

  a_burst_drops_quality :
  assert property (@(posedge clk) disable iff (!rst_n || hold)
      (burst_now && (&burst_history)) |=> !quality_ok);

  a_dead_drops_quality :
  assert property (@(posedge clk) disable iff (!rst_n || hold)
      (dead_now && (&dead_history)) |=> !quality_ok);

  a_closed_drops_quality :
  assert property (@(posedge clk) disable iff (!rst_n || hold) closed_now |=> !quality_ok);

  a_energy_drops_quality :
  assert property (@(posedge clk) disable iff (!rst_n || hold) energy_now |=> !quality_ok);

  a_excursion_drops_quality :
  assert property (@(posedge clk) disable iff (!rst_n || hold) excursion_now |=> !quality_ok);

  a_excursion_holds :
  assert property (@(posedge clk) disable iff (!rst_n || hold) excursion_now && !dead_fire |=> held);

  a_quality_alarm_held :
  assert property (@(posedge clk) disable iff (!rst_n || hold) $fell(
      quality_ok
  ) && $past(
      marker_lock
  ) |-> quality_alarm);

  a_quality_timeout_is_failed :
  assert property (@(posedge clk) disable iff (!rst_n) quality_timeout |-> failed);

  a_quality_timeout_on_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      quality_timeout
  ) |-> $past(
      quality_expired
  ));

  a_restart_is_drop :
  assert property (@(posedge clk) disable iff (!rst_n) quality_restart |-> !quality_ok);

  a_drop_holds_or_restarts :
  assert property (@(posedge clk) disable iff (!rst_n || hold) !quality_next |=> quality_restart ||
                   held);

  a_hold_leaves_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      held
  ) |-> $past(
      hold_end || hold || !marker_lock
  ));

  a_acq_failed_is_failed :
  assert property (@(posedge clk) disable iff (!rst_n) acq_failed |-> failed);

  a_good_lane_is_up :
  assert property (@(posedge clk) disable iff (!rst_n || hold) good |=> state != HEALTH_ACQUIRE);

  a_acq_failed_only_from_acquire :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      acq_failed
  ) |-> $past(
      state == HEALTH_ACQUIRE
  ));
`endif

endmodule
