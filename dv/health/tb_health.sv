// Health monitor testbench: directed causes and random traffic against a cycle model
module tb_health #(
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_BEATS = 400000,
    // 0 runs the default build (K = 32), 1 the P = 32 builds (K = 8)
    parameter bit SMALL = 0
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = SMALL ? ajr_cfg_small(2, 32, 8) : AJR_CFG_DEFAULT;
  localparam int unsigned K = CFG.K;
  localparam int unsigned K_LOG2 = $clog2(K);
  localparam int HALF = 16;
  localparam longint unsigned WATCHDOG = 800000;

  // Closed eye, as the lane management chapter gives it: at least 32 timing positions in
  // whole beats and at least two beats, against an average of about 256 beats, at least 8
  // per position
  localparam int unsigned CLOSED_BEATS = (K >= 16) ? 2 : (32 + K - 1) / K;
  localparam longint FLOOR_SUM = 8 * K;

  // Error energy, as the interface specification gives it: both errors of every position,
  // each magnitude clipped at half a spacing, over the last eight beats (at least 128 errors)
  localparam int unsigned ENERGY_BEATS = (2 * K >= 16) ? 8 : (128 + 2 * K - 1) / (2 * K);
  localparam int unsigned ENERGY_SAMPLES = ENERGY_BEATS * 2 * K;

  // Phase excursion, as the interface specification gives it: clock recovery's detector sum
  // over the last beats that hold at least 128 positions, against the limit per 16 positions
  localparam int unsigned EXCURSION_BEATS = (128 + K - 1) / K;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           soft_reset = 1'b0;
  logic                           pd_valid = 1'b0;
  ajr_pd_pos_t [           K-1:0] pd = '0;
  logic signed [ERR_W+4+K_LOG2:0] detector = '0;
  logic                           signal_detect = 1'b0;
  logic                           cdr_lock = 1'b0;
  logic                           marker_lock = 1'b0;
  logic                           good_marker = 1'b0;
  logic                           bad_marker = 1'b0;
  logic                           good_other = 1'b0;
  logic                           good;
  logic                           mapped = 1'b1;
  logic                           hold_failed = 1'b0;
  logic        [       MSE_W-1:0] mse_thresh = 16'd64;
  logic        [             3:0] mse_window_log2 = 4'd4;
  logic        [             7:0] burst_thresh = 8'd4;
  logic        [             3:0] bad_marker_thresh = 4'd3;
  logic        [             7:0] closed_thresh = 8'd28;
  logic        [             7:0] energy_limit = 8'd48;
  logic        [             7:0] excursion_limit = EXCURSION_LIMIT_DEFAULT;
  logic        [            15:0] acq_timeout = 16'd0;
  logic        [            15:0] quality_limit = 16'd0;
  logic        [       MSE_W-1:0] mse;
  logic                           quality_ok;
  logic                           quality_restart;
  logic                           quality_hold;
  logic                           quality_alarm;
  logic                           failed;
  logic                           failed_event;
  logic                           acq_failed;
  logic                           quality_timeout;

  ajr_health #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .pd_valid(pd_valid),
      .pd(pd),
      .detector(detector),
      .signal_detect(signal_detect),
      .cdr_lock(cdr_lock),
      .marker_lock(marker_lock),
      .marker_lock_next(marker_lock),
      .good_marker(good_marker),
      .bad_marker(bad_marker),
      .good(good),
      .mapped(mapped),
      .hold_failed(hold_failed),
      .mse_thresh(mse_thresh),
      .mse_window_log2(mse_window_log2),
      .burst_thresh(burst_thresh),
      .bad_marker_thresh(bad_marker_thresh),
      .closed_thresh(closed_thresh),
      .energy_limit(energy_limit),
      .excursion_limit(excursion_limit),
      .acq_timeout(acq_timeout),
      .quality_limit(quality_limit),
      .mse(mse),
      .quality_ok(quality_ok),
      .quality_restart(quality_restart),
      .quality_hold(quality_hold),
      .quality_alarm(quality_alarm),
      .failed(failed),
      .failed_event(failed_event),
      .acq_failed(acq_failed),
      .quality_timeout(quality_timeout)
  );

  always #5 clk = ~clk;

  // The lane's good state as the lane forms it, with its other terms in good_other
  assign good = good_other && signal_detect && cdr_lock && marker_lock && quality_ok &&
      !quality_hold && !failed;

  int unsigned rng = SEED * 32'h9E37_79B9 + 32'h1234_5678;
  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction
  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % int'(high - low + 1));
  endfunction

  int errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Cycle model of the monitor
  //
  // Cycle n is the clock edge that samples the inputs; the model's outputs
  // are what the monitor shows right after that edge.

  typedef enum int {
    M_ACQUIRE,
    M_UP,
    M_FAILED
  } model_state_e;

  longint unsigned since_reset;
  longint unsigned beat_sums[$];
  longint unsigned clipped_sums[$];
  longint detector_sums[$];
  bit model_valid_q;
  int model_burst_run;
  int model_dead_run;
  bit model_quality;
  int unsigned model_mse;
  bit model_mse_high;
  model_state_e model_state;
  bit model_event;
  bit model_window_clean;
  bit model_window_healthy;
  int model_bad_run;
  // Closed eye: energy, limit, enable and average as they stand after the previous edge
  longint model_energy;
  longint model_limit;
  bit model_closed_on;
  longint model_average;
  bit model_quality_alarm;
  bit model_lock_q;
  int model_acq_count;
  bit model_acq_failed;
  // Quality hold: the restart flag, the hold as it stands after the previous edge, the beats
  // counted towards the quality limit and the run of good state since a good marker
  bit model_restart;
  bit model_held;
  int model_quiet;
  int model_quality_count;
  bit model_good_run;
  bit model_quality_timeout;
  // The MSE window: the count within it, its end in the cycle before, and the length of the
  // cycle before, whose change restarts it
  int model_wcount;
  bit model_done_q;
  bit model_log2_known;
  int model_log2_q;

  // Beat sum of squares presented at step index i, zero outside the run
  function automatic longint beat_at(longint i);
    if (i < 0 || i >= longint'(beat_sums.size())) return 0;
    return longint'(beat_sums[i]);
  endfunction

  function automatic longint clipped_at(longint i);
    if (i < 0 || i >= longint'(clipped_sums.size())) return 0;
    return longint'(clipped_sums[i]);
  endfunction

  function automatic longint detector_at(longint i);
    if (i < 0 || i >= longint'(detector_sums.size())) return 0;
    return detector_sums[i];
  endfunction

  function automatic longint clipped_square(int e);
    int magnitude;
    magnitude = (e < 0) ? -e : e;
    if (magnitude > HALF) magnitude = HALF;
    return longint'(magnitude * magnitude);
  endfunction

  function automatic void model_reset();
    since_reset = 0;
    beat_sums.delete();
    clipped_sums.delete();
    detector_sums.delete();
    model_valid_q = 0;
    model_burst_run = 0;
    model_dead_run = 0;
    model_quality = 1;
    model_mse = 0;
    model_mse_high = 0;
    model_state = M_ACQUIRE;
    model_event = 0;
    model_window_clean = 0;
    model_window_healthy = 0;
    model_bad_run = 0;
    model_energy = 0;
    model_limit = longint'(1) << 62;
    model_closed_on = 0;
    model_average = 0;
    model_quality_alarm = 0;
    model_lock_q = 0;
    model_acq_count = 0;
    model_acq_failed = 0;
    model_restart = 0;
    model_held = 0;
    model_quiet = 0;
    model_quality_count = 0;
    model_good_run = 0;
    model_quality_timeout = 0;
    model_wcount = 0;
    model_done_q = 0;
  endfunction

  // The hold as the monitor shows it in the cycle before an edge: it ends in the cycle of a good
  // marker at the locked position with CDR lock, in the 128th cycle or later of quality_ok, or in
  // the first cycle without marker lock
  localparam int HOLD_QUIET = 128;

  function automatic bit model_hold_now();
    return model_held && marker_lock && !(good_marker && cdr_lock && model_quality &&
                                          model_quiet >= HOLD_QUIET - 1);
  endfunction

  function automatic void model_step();
    int large_count;
    bit outer;
    bit burst;
    bit dead;
    longint unsigned beat;
    longint unsigned window;
    bit window_end;
    bit window_done;
    bit window_restart;
    bit healthy;
    bit up;
    bit cause;
    bit declare;
    bit good_rise;
    bit bad_hit;
    bit closed;
    bit acq_expired;
    bit energy_high;
    bit excursion_high;
    longint excursion;
    bit dead_fire;
    bit restart;
    bit in_hold;
    bit hold_end;
    bit quality_beat;
    bit quality_expired;
    longint clipped;
    longint window_energy;
    longint reference;
    int unsigned length;

    length = 1 << mse_window_log2;
    large_count = 0;
    outer = 0;
    beat = 0;
    clipped = 0;
    for (int k = 0; k < int'(K); k++) begin
      int e;
      e = int'(pd[k].err);
      clipped += clipped_square(e) + clipped_square(int'(pd[k].err_prev));
      if (e > HALF || e < -HALF) large_count++;
      if (pd[k].level == 2'd0 || pd[k].level == 2'd3) outer = 1;
      beat += longint'(e * e);
    end
    burst = pd_valid && burst_thresh != 0 && large_count >= int'(burst_thresh);
    dead = pd_valid && !outer;
    model_burst_run = burst ? model_burst_run + 1 : 0;
    model_dead_run = dead ? model_dead_run + 1 : 0;

    // Quality hold as it stands before this edge, and the run of quality_ok before the next
    in_hold = model_hold_now();
    hold_end = model_held && marker_lock && !in_hold;
    if (!model_quality) model_quiet = 0;
    else if (model_quiet < HOLD_QUIET - 1) model_quiet++;

    // Closed eye, from the energy, limit and enable of the previous edge: no threshold write
    // may compare the energy with a limit formed from a value between the old and the new one
    closed = model_closed_on && 4 * model_energy >= model_limit;

    // Error energy: squares, beat sum and window take one stage each, so the compare at this
    // edge sees the window that ends with the beat presented three edges before
    window_energy = 0;
    for (int b = 0; b < int'(ENERGY_BEATS); b++) begin
      window_energy += clipped_at(longint'(since_reset) - 3 - b);
    end
    energy_high = cdr_lock && energy_limit != 0 &&
        window_energy >= longint'(energy_limit) * longint'(ENERGY_SAMPLES);
    clipped_sums.push_back(pd_valid ? clipped : 0);

    // Phase excursion: the detector sum comes registered from clock recovery with the beat
    // before, so it is valid with the pd_valid of the previous edge, and the compare at this
    // edge sees the window that the previous edges completed
    excursion = 0;
    for (int b = 1; b <= int'(EXCURSION_BEATS); b++) begin
      excursion += detector_at(longint'(since_reset) - b);
    end
    if (excursion < 0) excursion = -excursion;
    excursion_high = cdr_lock && marker_lock && excursion_limit != 0 &&
        16 * excursion >= longint'(excursion_limit) * longint'(EXCURSION_BEATS * K);
    detector_sums.push_back(model_valid_q ? longint'(detector) : 0);
    model_valid_q = pd_valid;

    dead_fire = model_dead_run >= 3;
    model_quality = !(model_burst_run >= 4 || dead_fire || closed || energy_high || excursion_high);
    if (!model_quality && marker_lock) model_quality_alarm = 1;
    else if ((marker_lock && !model_lock_q) || hold_end) model_quality_alarm = 0;
    model_lock_q = marker_lock;

    // A dead input, or any drop without CDR lock or marker lock, restarts the hunt; every other
    // drop holds the lane, and a further drop extends the hold
    restart = dead_fire || (!model_quality && !(cdr_lock && marker_lock));
    model_restart = restart;
    model_held = (!model_quality && !restart) || in_hold;

    // The squares and the beat sum take one stage each, so the beat sum register holds
    // the beat presented one edge before, and the energy the CLOSED_BEATS before that
    beat_sums.push_back(pd_valid ? beat : 0);
    reference = (model_average >>> 8) > FLOOR_SUM ? (model_average >>> 8) : FLOOR_SUM;
    model_limit = longint'(closed_thresh) * longint'(CLOSED_BEATS) * reference;
    model_closed_on = closed_thresh != 0;
    model_average = model_average + beat_at(longint'(since_reset) - 2) - (model_average >>> 8);
    model_energy = 0;
    for (int b = 1; b <= int'(CLOSED_BEATS); b++) model_energy += beat_at(longint'(since_reset) - b);
    window_done = model_done_q;

    // Failure rules, using the MSE that was published in the previous cycle. A lane is up from
    // the first cycle its good state is high, and only an up lane's MSE is compared.
    model_mse_high = window_done && model_mse > mse_thresh;
    bad_hit = bad_marker && bad_marker_thresh != 0 && (model_bad_run + 1) >= int'(bad_marker_thresh);
    up = model_state == M_UP || (model_state == M_ACQUIRE && good);
    cause = (model_state == M_UP && model_mse_high) || !signal_detect || !cdr_lock || bad_hit;
    acq_expired = model_state == M_ACQUIRE && mapped && acq_timeout != 0 &&
        model_acq_count >= int'(acq_timeout);
    // Quality limit: the beat in hold with CDR lock that brings the count to the limit
    quality_beat = in_hold && cdr_lock;
    quality_expired = quality_beat && model_state != M_FAILED && quality_limit != 0 &&
        model_quality_count + 1 >= int'(quality_limit);
    declare = (up && cause) || acq_expired || quality_expired;
    good_rise = model_state == M_ACQUIRE && good && !declare;

    // A change of the window length, or the lane coming up through its good state, restarts
    // the window
    window_restart = (model_log2_known && int'(mse_window_log2) != model_log2_q) || good_rise;
    window_end = !window_restart && model_wcount >= int'(length) - 1;
    healthy = pd_valid && signal_detect && cdr_lock && (marker_lock || !mapped) && !in_hold;

    // The count clears at a good marker at the locked position of a lane that has been good
    // since the one before
    if (good && good_marker && marker_lock && model_good_run) model_quality_count = 0;
    else if (quality_beat && model_quality_count != 65535) model_quality_count++;
    model_good_run = good && ((good_marker && marker_lock) || model_good_run);

    // Beats in a row without CDR lock while acquiring, saturating at 16 bits
    if (cdr_lock || model_state != M_ACQUIRE) model_acq_count = 0;
    else if (model_acq_count != 65535) model_acq_count++;

    model_event = 0;
    if (declare) begin
      if (acq_expired) model_acq_failed = 1;
      if (quality_expired) model_quality_timeout = 1;
      model_state = M_FAILED;
      model_event = 1;
    end else if (good_rise) begin
      model_state = M_UP;
    end else if (model_state != M_UP && window_done && model_window_clean && !model_mse_high &&
                 !(model_state == M_FAILED && hold_failed)) begin
      model_state = M_UP;
      model_acq_failed = 0;
      model_quality_timeout = 0;
    end

    if (window_restart) begin
      model_window_healthy = 0;
    end else if (window_end) begin
      model_window_clean   = model_window_healthy && healthy && !declare;
      model_window_healthy = 1;
    end else if (!healthy || declare) begin
      model_window_healthy = 0;
    end

    if (good_marker) model_bad_run = 0;
    else if (bad_marker && model_bad_run < 15) model_bad_run++;

    if (window_end) begin
      window = 0;
      for (int i = 0; i < int'(length); i++) begin
        int index;
        index = int'(since_reset) - 2 - i;
        if (index >= 0) window += beat_sums[index];
      end
      model_mse = int'(window >> (K_LOG2 + mse_window_log2));
    end
    model_done_q = window_end;
    model_wcount = (window_end || window_restart) ? 0 : model_wcount + 1;
    model_log2_q = int'(mse_window_log2);
    model_log2_known = 1;
    since_reset++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Compare right after every edge once the model runs. The hold is combinational on the
  // marker inputs, so it is compared at the edge, against the model before the edge.
  bit model_on = 0;

  always @(posedge clk) begin
    if (model_on) begin
      if (rst_n && quality_hold !== model_hold_now())
        fail($sformatf("quality_hold %b, model %b", quality_hold, model_hold_now()));
      if (!rst_n) begin
        model_reset();
        model_log2_known = 0;
      end else if (soft_reset) begin
        model_reset();
        model_log2_q = int'(mse_window_log2);
        model_log2_known = 1;
      end else begin
        model_step();
      end
      #1;
      if (quality_ok !== model_quality)
        fail($sformatf("quality_ok %b, model %b", quality_ok, model_quality));
      if (mse !== MSE_W'(model_mse)) fail($sformatf("mse %0d, model %0d", mse, model_mse));
      if (failed !== (model_state == M_FAILED))
        fail($sformatf("failed %b, model state %s", failed, model_state.name()));
      if (failed_event !== model_event)
        fail($sformatf("failed_event %b, model %b", failed_event, model_event));
      if (quality_alarm !== model_quality_alarm)
        fail($sformatf("quality_alarm %b, model %b", quality_alarm, model_quality_alarm));
      if (acq_failed !== model_acq_failed)
        fail($sformatf("acq_failed %b, model %b", acq_failed, model_acq_failed));
      if (quality_restart !== model_restart)
        fail($sformatf("quality_restart %b, model %b", quality_restart, model_restart));
      if (quality_timeout !== model_quality_timeout)
        fail($sformatf("quality_timeout %b, model %b", quality_timeout, model_quality_timeout));
    end
  end

  // Stimulus helpers, applied away from the edge

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic void quiet_beat(int spread);
    for (int k = 0; k < int'(K); k++) begin
      pd[k].err   = ERR_W'(rand_range(-spread, spread));
      pd[k].level = 2'(rand_range(0, 3));
    end
    pd[0].level = 2'd3;
  endfunction

  function automatic void burst_beat(int count);
    quiet_beat(8);
    for (int k = 0; k < count && k < int'(K); k++) pd[k].err = (k % 2) ? ERR_W'(17) : -ERR_W'(40);
  endfunction

  function automatic void dead_beat();
    for (int k = 0; k < int'(K); k++) begin
      pd[k].err   = ERR_W'(rand_range(-4, 4));
      pd[k].level = 2'(rand_range(1, 2));
    end
  endfunction

  task automatic healthy_inputs();
    pd_valid = 1;
    signal_detect = 1;
    cdr_lock = 1;
    marker_lock = 1;
    good_marker = 0;
    bad_marker = 0;
    good_other = 1;
  endtask

  task automatic do_reset();
    rst_n = 0;
    tick(3);
    rst_n = 1;
  endtask

  // Run quiet traffic until the lane is up. A marker every 16 beats ends a quality hold once
  // quality_ok has been up for 128 cycles.
  task automatic bring_up();
    int guard;
    healthy_inputs();
    guard = 0;
    while (!(dut.state == 2'd1) && guard < 4 * (1 << mse_window_log2) + 200) begin
      quiet_beat(6);
      good_marker = (guard % 16) == 0;
      tick();
      guard++;
    end
    good_marker = 0;
    if (dut.state != 2'd1) fail("lane never came up on quiet traffic");
  endtask

  task automatic expect_failed_within(int limit, string cause_name);
    int waited;
    waited = 0;
    while (!failed && waited < limit) begin
      quiet_beat(6);
      tick();
      waited++;
    end
    if (!failed) fail($sformatf("%s did not fail the lane within %0d beats", cause_name, limit));
    else $display("  %s: failed after %0d beats", cause_name, waited);
  endtask

  // Directed cases

  task automatic case_mse_reference();
    $display("case: MSE against the reference over several windows");
    for (int w = 0; w <= 6; w += 2) begin
      mse_window_log2 = 4'(w);
      soft_reset = 1;
      tick();
      soft_reset = 0;
      healthy_inputs();
      for (int b = 0; b < (8 << w) + 10; b++) begin
        quiet_beat(rand_range(0, 127));
        pd_valid = (rand32() % 8) != 0;
        tick();
      end
    end
    mse_window_log2 = 4'd4;
  endtask

  task automatic case_causes();
    $display("case: every failure cause");
    mse_thresh = 16'd64;
    bad_marker_thresh = 4'd3;

    bring_up();
    for (int b = 0; b < 40; b++) begin
      quiet_beat(60);
      tick();
    end
    expect_failed_within(40, "MSE over threshold");
    bring_up();

    cdr_lock = 0;
    tick();
    cdr_lock = 1;
    expect_failed_within(2, "CDR lock loss");
    bring_up();

    signal_detect = 0;
    tick();
    signal_detect = 1;
    expect_failed_within(2, "signal detect low");
    bring_up();

    for (int m = 0; m < 3; m++) begin
      bad_marker = 1;
      quiet_beat(6);
      tick();
      bad_marker = 0;
      if (m < 2 && failed) fail("failed before the bad-marker run reached its threshold");
      tick(5);
    end
    if (!failed) fail("bad-marker run did not fail the lane");
    good_marker = 1;
    tick();
    good_marker = 0;
    bring_up();

    // A good marker breaks the run
    bad_marker = 1;
    tick();
    bad_marker = 0;
    tick(3);
    good_marker = 1;
    tick();
    good_marker = 0;
    for (int m = 0; m < 2; m++) begin
      bad_marker = 1;
      tick();
      bad_marker = 0;
      tick(3);
    end
    if (failed) fail("bad markers split by a good marker failed the lane");

    // A run longer than the counter still fails the lane
    bad_marker_thresh = 4'd0;
    for (int m = 0; m < 17; m++) begin
      bad_marker = 1;
      tick();
      bad_marker = 0;
      tick(2);
    end
    if (failed) fail("bad markers failed the lane with the check disabled");
    bad_marker_thresh = 4'd3;
    bad_marker = 1;
    tick();
    bad_marker = 0;
    if (!failed) fail("a saturated bad-marker run did not fail the lane");
    good_marker = 1;
    tick();
    good_marker = 0;
    bring_up();

    // An unmapped lane needs no marker lock to recover, a mapped one does
    signal_detect = 0;
    tick();
    signal_detect = 1;
    marker_lock = 0;
    mapped = 1;
    for (int b = 0; b < 3 * 16 + 8; b++) begin
      quiet_beat(6);
      tick();
    end
    if (!failed) fail("mapped lane without marker lock recovered");
    mapped = 0;
    for (int b = 0; b < 3 * 16 + 8; b++) begin
      quiet_beat(6);
      tick();
    end
    if (failed) fail("unmapped lane did not recover without marker lock");
    mapped = 1;
    marker_lock = 1;

    // The lane manager holds a failure while a repair of the lane is open
    hold_failed = 1;
    cdr_lock = 0;
    tick();
    cdr_lock = 1;
    for (int b = 0; b < 5 * 16; b++) begin
      quiet_beat(6);
      tick();
    end
    if (!failed) fail("held failure cleared");
    hold_failed = 0;
    for (int b = 0; b < 3 * 16; b++) begin
      quiet_beat(6);
      tick();
    end
    if (failed) fail("failure not cleared after the hold ended");
  endtask

  task automatic case_fast_detector();
    int latency;
    $display("case: fast detector latency");
    // The bursts below close the eye too, so those checks are off here
    closed_thresh = 8'd0;
    energy_limit = 8'd0;
    burst_thresh = 8'd4;
    healthy_inputs();
    for (int b = 0; b < 10; b++) begin
      quiet_beat(6);
      tick();
    end

    // Three burst beats and |err| of exactly half a spacing never fire
    for (int b = 0; b < 3; b++) begin
      burst_beat(6);
      tick();
    end
    quiet_beat(6);
    for (int k = 0; k < int'(K); k++) pd[k].err = (k % 2) ? ERR_W'(16) : -ERR_W'(16);
    tick();
    if (!quality_ok) fail("quality_ok dropped without four burst beats");

    // Four burst beats: low right after the fourth
    latency = -1;
    for (int b = 0; b < 8; b++) begin
      if (b < 4) burst_beat(4);
      else quiet_beat(6);
      tick();
      if (!quality_ok && latency < 0) latency = b + 1;
    end
    $display("  burst: quality_ok low %0d beats after the first burst beat was presented", latency);
    if (latency != 4) fail($sformatf("burst latency %0d beats, expected 4", latency));

    // Dead input: low right after the third inner-only beat
    latency = -1;
    for (int b = 0; b < 6; b++) begin
      if (b < 3) dead_beat();
      else quiet_beat(6);
      tick();
      if (!quality_ok && latency < 0) latency = b + 1;
    end
    $display("  dead input: quality_ok low %0d beats after the first inner-only beat", latency);
    if (latency != 3) fail($sformatf("dead-input latency %0d beats, expected 3", latency));

    // A zero threshold turns the burst check off
    burst_thresh = 8'd0;
    for (int b = 0; b < 6; b++) begin
      burst_beat(16);
      tick();
    end
    if (!quality_ok) fail("burst check fired with a zero threshold");
    burst_thresh = 8'd4;
    closed_thresh = 8'd28;
    energy_limit = 8'd48;
  endtask

  // Every position at the error `e`, signs alternating, with an outer decision
  function automatic void flat_beat(int e);
    for (int k = 0; k < int'(K); k++) begin
      pd[k].err   = (k % 2) ? ERR_W'(e) : -ERR_W'(e);
      pd[k].level = 2'(rand_range(0, 3));
    end
    pd[0].level = 2'd3;
  endfunction

  task automatic settle_flat(int e, int beats);
    for (int b = 0; b < beats; b++) begin
      flat_beat(e);
      tick();
    end
  endtask

  task automatic case_closed_eye();
    int latency;
    int needed;
    int expected;
    $display("case: closed eye, %0d beats of %0d positions against the average", CLOSED_BEATS, K);
    healthy_inputs();
    burst_thresh = 8'd0;
    closed_thresh = 8'd28;
    energy_limit = 8'd0;

    // Errors of 4 LSB settle the average at 16 per position, above the floor of 8. Beats
    // with every error at 16 (256 per position) then fire once 4 x energy reaches
    // 28 x CLOSED_BEATS x 16 K, which takes this many of them:
    needed = 0;
    while (4 * (256 * needed + 16 * (int'(CLOSED_BEATS) - needed)) < 28 * int'(CLOSED_BEATS) * 16)
      needed++;
    expected = needed + 2;
    settle_flat(4, 2000);
    if (!quality_ok) fail("flat errors of 4 LSB dropped quality_ok");
    latency = -1;
    for (int b = 0; b < 10; b++) begin
      if (b < needed) flat_beat(16);
      else flat_beat(4);
      tick();
      if (!quality_ok && latency < 0) latency = b + 1;
    end
    $display("  closed eye: quality_ok low %0d beats after the first closed beat (%0d closed beats needed)",
             latency, needed);
    if (latency != expected) fail($sformatf("closed-eye latency %0d beats, expected %0d", latency, expected));

    // The alarm seen by software holds until the marker lock rises again
    settle_flat(4, 50);
    if (!quality_alarm) fail("quality_alarm not held after the drop");
    marker_lock = 0;
    tick(3);
    if (!quality_alarm) fail("quality_alarm cleared while the lane was not locked");
    marker_lock = 1;
    tick();
    if (quality_alarm) fail("quality_alarm not cleared by the marker lock");

    // A drop while the lane is not marker-locked took no locked lane down
    marker_lock = 0;
    settle_flat(4, 2000);
    for (int b = 0; b < 4; b++) begin
      flat_beat(16);
      tick();
    end
    if (quality_ok) fail("closed eye did not drop quality_ok on an unlocked lane");
    if (quality_alarm) fail("quality_alarm set by a drop on an unlocked lane");
    marker_lock = 1;

    // Noise at three times the average never fires: errors of 7 give 49 per position
    settle_flat(4, 2000);
    for (int b = 0; b < 200; b++) begin
      flat_beat(7);
      tick();
      if (!quality_ok) begin
        fail("errors of 7 LSB against an average of 16 dropped quality_ok");
        break;
      end
    end

    // The average follows a noisier lane, so the same errors no longer fire once it settles
    settle_flat(10, 2000);
    for (int b = 0; b < int'(CLOSED_BEATS) + 4; b++) begin
      flat_beat(16);
      tick();
      if (!quality_ok) begin
        fail("errors of 16 LSB against an average of 100 dropped quality_ok");
        break;
      end
    end

    // Below the floor: after errors of 1 LSB, errors of 5 LSB (25 per position) are 25 times
    // the average but only about three times the floor of 8, and never fire
    settle_flat(1, 2000);
    for (int b = 0; b < 20; b++) begin
      flat_beat(5);
      tick();
      if (!quality_ok) begin
        fail("errors of 5 LSB after 1 LSB dropped quality_ok although the floor is 8");
        break;
      end
    end
    settle_flat(1, 2000);
    latency = -1;
    for (int b = 0; b < 20; b++) begin
      flat_beat(16);
      tick();
      if (!quality_ok && latency < 0) latency = b + 1;
    end
    if (latency < 0) fail("a closed eye after errors below the floor did not fire");

    // A zero threshold turns the check off
    closed_thresh = 8'd0;
    settle_flat(1, 300);
    for (int b = 0; b < 20; b++) begin
      flat_beat(40);
      tick();
      if (!quality_ok) begin
        fail("closed-eye check fired with a zero threshold");
        break;
      end
    end
    closed_thresh = 8'd28;
    burst_thresh = 8'd4;
    energy_limit = 8'd48;
    settle_flat(4, 300);
  endtask

  // Errors for the error-energy case. A beat of `count` errors at `high` and the rest at `low`,
  // spread over both errors of the positions, with an outer decision so no other check fires.
  function automatic void energy_beat(int high, int count, int low);
    for (int k = 0; k < int'(K); k++) begin
      pd[k].err = ERR_W'((2 * k < count) ? high : low);
      pd[k].err_prev = ERR_W'((2 * k + 1 < count) ? -high : -low);
      pd[k].level = 2'(rand_range(0, 3));
    end
    pd[0].level = 2'd3;
  endfunction

  // Noise with a mean square of 20 LSB per error, the slicer's at the operating SNR
  function automatic int noise();
    return rand_range(-4, 4) + rand_range(-4, 4) + rand_range(-4, 4);
  endfunction

  // Every error drawn from `spread` (0 for operating noise), with an outer decision
  function automatic void noisy_beat(int spread);
    for (int k = 0; k < int'(K); k++) begin
      pd[k].err = ERR_W'(spread > 0 ? rand_range(-spread, spread) : noise());
      pd[k].err_prev = ERR_W'(spread > 0 ? rand_range(-spread, spread) : noise());
      pd[k].level = 2'(rand_range(0, 3));
    end
    pd[0].level = 2'd3;
  endfunction

  task automatic case_error_energy();
    int latency;
    int needed;
    bit dropped;
    $display("case: error energy, %0d beats of %0d errors against an absolute limit", ENERGY_BEATS,
             2 * K);
    healthy_inputs();
    burst_thresh = 8'd0;
    closed_thresh = 8'd0;
    energy_limit = 8'd48;

    // Three quarters of the errors at 8 LSB give exactly 48 per error: one error of 7 in the
    // window keeps it below the limit, and a whole window at 48 reaches it
    for (int b = 0; b < int'(ENERGY_BEATS) + 6; b++) begin
      energy_beat(8, 3 * int'(K) / 2, 0);
      if (b == 2) pd[0].err = ERR_W'(7);
      tick();
      if (b <= int'(ENERGY_BEATS) + 4 && !quality_ok) begin
        fail("a window of 15 LSB below the limit dropped quality_ok");
        break;
      end
    end
    if (quality_ok) fail("a window exactly at the limit did not drop quality_ok");
    energy_beat(0, 0, 0);
    tick(int'(ENERGY_BEATS) + 4);
    if (!quality_ok) fail("quality_ok still low after a silent window");

    // Latency from silence: errors at the clip give 256 per error, so the window reaches
    // the limit after `needed` such beats, and quality_ok drops three edges later
    needed = (48 * int'(ENERGY_SAMPLES) + 256 * 2 * int'(K) - 1) / (256 * 2 * int'(K));
    latency = -1;
    for (int b = 0; b < int'(ENERGY_BEATS) + 6; b++) begin
      if (b < needed) energy_beat(16, 2 * int'(K), 0);
      else energy_beat(0, 0, 0);
      tick();
      if (!quality_ok && latency < 0) latency = b + 1;
    end
    $display("  error energy: quality_ok low %0d beats after the first loud beat (%0d needed)", latency,
             needed);
    if (latency != needed + 3)
      fail($sformatf("error-energy latency %0d beats, expected %0d", latency, needed + 3));
    if (!quality_alarm) fail("quality_alarm not set by an error-energy drop of a locked lane");
    tick(int'(ENERGY_BEATS) + 4);

    // Magnitudes are clipped at half a spacing: two errors of 100 LSB in a quiet window count
    // 256 each, where unclipped they would take the window far past the limit
    for (int b = 0; b < 3 * int'(ENERGY_BEATS); b++) begin
      energy_beat(4, 2 * int'(K), 4);
      if (b == int'(ENERGY_BEATS)) begin
        pd[1].err = ERR_W'(100);
        pd[1].err_prev = -ERR_W'(100);
      end
      tick();
      if (!quality_ok) begin
        fail("two outlying errors in a quiet window dropped quality_ok");
        break;
      end
    end

    // Operating noise (20 per error) never fires. Beats with their errors spread over most of
    // the eye (60 per error, as after a phase step at the operating SNR) fire, although they
    // stay below the closed-eye limit at its default of 5 times the lane's average.
    closed_thresh = CLOSED_THRESH_DEFAULT;
    burst_thresh = 8'(BURST_THRESH_DEFAULT);
    energy_limit = ENERGY_LIMIT_DEFAULT;

    for (int b = 0; b < 4020; b++) begin
      noisy_beat(0);
      tick();
      if (!quality_ok) begin
        fail("operating noise dropped quality_ok");
        break;
      end
    end
    dropped = 0;
    for (int b = 0; b < 20; b++) begin
      if (b < 12) noisy_beat(13);
      else noisy_beat(0);
      tick();
      if (!quality_ok) dropped = 1;
    end
    if (!dropped) fail("twelve beats of errors across the eye did not drop quality_ok");
    for (int b = 0; b < 400; b++) begin
      noisy_beat(0);
      tick();
    end

    // The same beats with the check off pass every other check
    energy_limit = 8'd0;
    dropped = 0;
    for (int b = 0; b < 20; b++) begin
      if (b < 12) noisy_beat(13);
      else noisy_beat(0);
      tick();
      if (!quality_ok) dropped = 1;
    end
    if (dropped) fail("errors across the eye dropped quality_ok with the energy check off");
    energy_limit = ENERGY_LIMIT_DEFAULT;

    // Without CDR lock the check is off, and it fires in the first edge with lock
    burst_thresh = 8'd0;
    closed_thresh = 8'd0;
    cdr_lock = 0;
    for (int b = 0; b < int'(ENERGY_BEATS) + 4; b++) begin
      energy_beat(16, 2 * int'(K), 0);
      tick();
      if (!quality_ok) begin
        fail("error energy dropped quality_ok without CDR lock");
        break;
      end
    end
    cdr_lock = 1;
    tick();
    if (quality_ok) fail("error energy did not drop quality_ok in the first edge with CDR lock");
    energy_beat(0, 0, 0);
    tick(int'(ENERGY_BEATS) + 4);
    closed_thresh = 8'd28;
    burst_thresh = 8'd4;
    energy_limit = 8'd48;
    settle_flat(4, 300);
  endtask

  task automatic case_acq_timeout();
    int waited;
    $display("case: acquisition timeout");
    acq_timeout = 16'd100;
    mapped = 1;
    pd_valid = 1;
    signal_detect = 0;
    cdr_lock = 0;
    marker_lock = 0;

    // A mapped lane without CDR lock from reset fails once it has acquired for 100 beats
    do_reset();
    waited = 0;
    while (!failed && waited < 200) begin
      quiet_beat(6);
      tick();
      waited++;
    end
    $display("  dark mapped lane: failed %0d beats after reset", waited);
    if (waited != 101) fail($sformatf("acquisition timeout after %0d beats, expected 101", waited));
    if (!acq_failed) fail("acq_failed not set with the timeout failure");

    // It recovers as any failed lane, and acq_failed clears with it
    healthy_inputs();
    waited = 0;
    while (failed && waited < 200) begin
      quiet_beat(6);
      tick();
      waited++;
    end
    if (failed || acq_failed) fail("lane failed by the acquisition timeout did not recover");

    // An unmapped lane is not failed, and fails once it is mapped
    signal_detect = 0;
    cdr_lock = 0;
    mapped = 0;
    do_reset();
    for (int b = 0; b < 300; b++) begin
      quiet_beat(6);
      tick();
    end
    if (failed) fail("unmapped lane failed by the acquisition timeout");
    mapped = 1;
    tick(2);
    if (!failed || !acq_failed) fail("lane mapped after the timeout was not failed");

    // CDR lock before the timeout restarts the count
    do_reset();
    for (int b = 0; b < 250; b++) begin
      cdr_lock = (b == 80) || (b == 170);
      quiet_beat(6);
      tick();
      if (failed && b < 270) begin
        fail($sformatf("lane failed at beat %0d although CDR lock came every 90 beats", b));
        break;
      end
    end
    cdr_lock = 0;
    tick(100);
    if (!failed) fail("lane not failed 100 beats after its last CDR lock");

    // A zero timeout disables the check
    acq_timeout = 16'd0;
    do_reset();
    tick(400);
    if (failed) fail("acquisition timeout fired with a zero timeout");
    acq_timeout = 16'd100;

    // An up lane that loses lock fails through the CDR cause, not the timeout
    healthy_inputs();
    bring_up();
    cdr_lock = 0;
    tick();
    if (acq_failed) fail("a lane failed from up set acq_failed");
    cdr_lock = 1;
    acq_timeout = 16'd0;
    bring_up();
  endtask

  // A lane counts as up from the first cycle its good state is high, so every cause fails it
  // from then on, long before a whole window of good health could have brought it up. Each run
  // starts from reset with the good state low for `low_beats` beats, raises it and returns right
  // after the edge that sampled it high.
  task automatic good_from_reset(int low_beats, int spread);
    do_reset();
    healthy_inputs();
    good_other = 0;
    for (int b = 0; b < low_beats; b++) begin
      quiet_beat(b < low_beats - 1 ? spread : 6);
      tick();
    end
    good_other = 1;
    quiet_beat(6);
    tick();
    if (dut.state != 2'd1) fail("lane not up in the cycle after its good state rose");
  endtask

  task automatic expect_failed_now(string cause_name);
    if (!failed) fail($sformatf("%s on a lane up through its good state did not fail it", cause_name));
    if (failed && !failed_event) fail($sformatf("no failed_event with the %s failure", cause_name));
    if (acq_failed) fail($sformatf("%s set acq_failed on a lane that had been good", cause_name));
  endtask

  task automatic case_early_up();
    int waited;
    bit was_failed;
    $display("case: causes on a lane up through its good state");
    mse_window_log2 = 4'd4;
    mse_thresh = 16'd64;
    bad_marker_thresh = 4'd3;
    acq_timeout = 16'd100;
    quality_limit = 16'd0;

    // Signal detect falling and staying low 1 to 12 beats after the rise, with the timeout on
    // and off. The lane is failed in the cycle after the low signal detect is seen.
    for (int delay = 1; delay <= 12; delay += 11) begin
      for (int timeout_on = 0; timeout_on < 2; timeout_on++) begin
        acq_timeout = timeout_on ? 16'd100 : 16'd0;
        good_from_reset(5, 6);
        for (int b = 1; b < delay; b++) begin
          quiet_beat(6);
          tick();
        end
        signal_detect = 0;
        cdr_lock = 0;
        quiet_beat(6);
        tick();
        expect_failed_now($sformatf("signal loss %0d beats after the rise", delay));
        was_failed = failed;
        for (int b = 0; b < 300; b++) begin
          quiet_beat(6);
          tick();
          if (was_failed && !failed) begin
            fail("lane without signal recovered");
            break;
          end
        end
        if (acq_failed) fail("the acquisition timeout claimed a lane failed by its signal loss");
      end
    end
    acq_timeout = 16'd100;

    // CDR lock falling for one beat
    good_from_reset(5, 6);
    quiet_beat(6);
    tick(2);
    cdr_lock = 0;
    tick();
    cdr_lock = 1;
    expect_failed_now("CDR lock loss");

    // A run of three bad markers
    good_from_reset(5, 6);
    for (int m = 0; m < 3; m++) begin
      bad_marker = 1;
      quiet_beat(6);
      tick();
      bad_marker = 0;
      if (m < 2 && failed) fail("failed before the bad-marker run reached its threshold");
      if (m < 2) tick(2);
    end
    expect_failed_now("bad-marker run");
    good_marker = 1;
    tick();
    good_marker = 0;

    // MSE. The fast checks are off so that only the MSE can act on the loud beats. The window
    // running at the rise is dropped: loud beats until two beats before the rise, in a window
    // that would end right after it, fail nothing. The beat sum trails the detector by two
    // beats, so the first window compared holds the beat before the rise.
    burst_thresh = 8'd0;
    closed_thresh = 8'd0;
    energy_limit = 8'd0;
    good_from_reset(14, 100);
    for (int b = 0; b < 100; b++) begin
      quiet_beat(6);
      tick();
      if (failed) begin
        fail("the MSE of a window begun while acquiring failed the lane");
        break;
      end
    end

    // The window restarts with the rise, so loud beats from the rise on are published and
    // compared at the end of the first window, in the 17th cycle after the rise with a window
    // of 16 beats
    good_from_reset(5, 6);
    waited = 0;
    while (!failed && waited < 40) begin
      quiet_beat(100);
      tick();
      waited++;
    end
    $display("  MSE: failed %0d cycles after the rise", waited);
    if (waited != 17) fail($sformatf("MSE failed the lane %0d cycles after the rise, expected 17", waited));
    expect_failed_now("MSE over threshold");
    burst_thresh = 8'd4;
    closed_thresh = 8'd28;
    energy_limit = 8'd48;

    // A lane whose good state never rose is failed only by the acquisition timeout
    do_reset();
    healthy_inputs();
    good_other = 0;
    for (int b = 0; b < 5; b++) begin
      quiet_beat(6);
      tick();
    end
    signal_detect = 0;
    cdr_lock = 0;
    waited = 0;
    while (!failed && waited < 300) begin
      quiet_beat(6);
      tick();
      waited++;
    end
    if (waited != 101 || !acq_failed)
      fail($sformatf("lane never good was failed %0d beats after its loss (acq_failed %b), expected 101 by the timeout",
                     waited, acq_failed));
    acq_timeout = 16'd0;
    do_reset();
    healthy_inputs();
    good_other = 0;
    tick(5);
    signal_detect = 0;
    cdr_lock = 0;
    tick(2000);
    if (failed) fail("lane never good was failed with the acquisition timeout off");

    healthy_inputs();
    do_reset();
    bring_up();
  endtask

  // Phase excursion

  // Quiet beats with every detector sum at `value`, checking that quality_ok stays up
  task automatic detector_quiet(int value, int beats, string what);
    for (int b = 0; b < beats; b++) begin
      quiet_beat(6);
      detector = $bits(detector)'(value);
      tick();
      if (!quality_ok) begin
        fail($sformatf("%s dropped quality_ok", what));
        break;
      end
    end
  endtask

  // Detector sums at `value` until quality_ok drops; returns the beats taken, the first
  // beat counted as one, or -1
  task automatic detector_until_drop(int value, int limit, output int latency);
    latency = -1;
    for (int b = 0; b < limit && latency < 0; b++) begin
      quiet_beat(6);
      detector = $bits(detector)'(value);
      tick();
      if (!quality_ok) latency = b + 1;
    end
  endtask

  // Quiet beats with a marker every 16 until the quality hold has ended
  task automatic end_hold();
    int guard;
    detector = '0;
    guard = 0;
    while (quality_hold && guard < 400) begin
      quiet_beat(6);
      good_marker = (guard % 16) == 15;
      tick();
      guard++;
    end
    good_marker = 0;
    if (quality_hold) fail("quality hold did not end at a marker");
  endtask

  task automatic case_excursion();
    int per_beat;
    int latency;
    $display("case: phase excursion, %0d beats of %0d positions", EXCURSION_BEATS, K);
    closed_thresh = 8'd0;
    energy_limit = 8'd0;
    burst_thresh = 8'd4;
    quality_limit = 16'd0;
    excursion_limit = EXCURSION_LIMIT_DEFAULT;
    do_reset();
    bring_up();

    // A beat's sum at the limit is limit x K / 16, so a whole window of them is exactly at it
    per_beat = int'(excursion_limit) * int'(K) / 16;
    detector_quiet(per_beat - 1, 4 * int'(EXCURSION_BEATS), "detector just under the limit");
    detector_until_drop(per_beat, 4 * int'(EXCURSION_BEATS), latency);
    $display("  at the limit: quality_ok low %0d beats after the first such beat", latency);
    if (latency != int'(EXCURSION_BEATS) + 1)
      fail($sformatf("excursion latency %0d beats, expected %0d", latency, EXCURSION_BEATS + 1));
    if (!quality_hold || quality_restart || !quality_alarm)
      fail("an excursion of a locked lane did not start a quality hold");
    end_hold();

    detector_quiet(-(per_beat - 1), 4 * int'(EXCURSION_BEATS),
                   "negative detector just under the limit");
    detector_until_drop(-per_beat, 4 * int'(EXCURSION_BEATS), latency);
    if (latency != int'(EXCURSION_BEATS) + 1)
      fail($sformatf(
           "negative excursion latency %0d beats, expected %0d", latency, EXCURSION_BEATS + 1));
    end_hold();

    // Not without marker lock, nor with a zero limit, nor from beats without pd_valid. Each
    // spell ends with a window of zero sums, so the check is back in force on a clean window.
    marker_lock = 0;
    detector_quiet(4 * per_beat, 4 * int'(EXCURSION_BEATS), "an excursion without marker lock");
    detector_quiet(0, int'(EXCURSION_BEATS) + 1, "a zero detector sum");
    marker_lock = 1;
    excursion_limit = 8'd0;
    detector_quiet(4 * per_beat, 4 * int'(EXCURSION_BEATS), "an excursion with a zero limit");
    detector_quiet(0, int'(EXCURSION_BEATS) + 1, "a zero detector sum");
    excursion_limit = EXCURSION_LIMIT_DEFAULT;
    detector_quiet(0, 2, "a zero detector sum");
    pd_valid = 0;
    detector_quiet(0, 1, "a zero detector sum");
    detector_quiet(4 * per_beat, 4 * int'(EXCURSION_BEATS), "detector sums without pd_valid");
    detector = '0;
    pd_valid = 1;
    detector_quiet(0, 2 * int'(EXCURSION_BEATS), "a zero detector sum");

    // Threshold writes under traffic: the new limit holds from the next edge
    excursion_limit = EXCURSION_LIMIT_DEFAULT + 8'd40;
    detector_quiet(per_beat, 4 * int'(EXCURSION_BEATS),
                   "the default limit's sum under a higher limit");
    quiet_beat(6);
    excursion_limit = EXCURSION_LIMIT_DEFAULT - 8'd20;
    tick();
    if (quality_ok) fail("a lowered excursion limit did not fire from the next edge");
    excursion_limit = 8'd0;
    end_hold();
    detector = $bits(detector)'(per_beat);
    detector_quiet(per_beat, 4 * int'(EXCURSION_BEATS), "an excursion with a zero limit");
    excursion_limit = EXCURSION_LIMIT_DEFAULT + 8'd2;
    detector_quiet(per_beat, 4 * int'(EXCURSION_BEATS), "a limit written from zero above the sum");
    detector = '0;
    excursion_limit = EXCURSION_LIMIT_DEFAULT;
    burst_thresh = 8'd4;
    closed_thresh = 8'd28;
    energy_limit = 8'd48;
  endtask

  // Quality hold and the quality limit

  // Four burst beats, then quiet beats until quality_ok is low. Returns with the first cycle of
  // the drop just begun (the edge that lowered quality_ok has passed).
  task automatic drop_by_burst();
    int guard;
    for (int b = 0; b < 4; b++) begin
      burst_beat(4);
      tick();
    end
    guard = 0;
    while (quality_ok && guard < 4) begin
      quiet_beat(6);
      tick();
      guard++;
    end
    if (quality_ok) fail("four burst beats did not drop quality_ok");
    quiet_beat(6);
  endtask

  task automatic marker_beat();
    good_marker = 1;
    quiet_beat(6);
    tick();
    good_marker = 0;
  endtask

  task automatic case_quality_hold();
    $display("case: quality hold");
    closed_thresh = 8'd0;
    energy_limit = 8'd0;
    burst_thresh = 8'd4;
    quality_limit = 16'd0;
    bring_up();

    // A burst on a marker-locked lane with CDR lock holds the lane instead of restarting it
    drop_by_burst();
    if (quality_restart) fail("a burst with CDR lock and marker lock restarted the hunt");
    if (!quality_hold) fail("a burst with CDR lock and marker lock did not start quality hold");
    if (!quality_alarm) fail("quality_alarm not set by a drop into quality hold");

    // The hold outlasts the drop, and a bad marker does not end it
    for (int b = 0; b < 30; b++) begin
      quiet_beat(6);
      tick();
    end
    if (!quality_ok || !quality_hold) fail("quality hold did not outlast the drop");
    bad_marker = 1;
    #1;
    if (!quality_hold) fail("a bad marker ended quality hold");
    tick();
    bad_marker = 0;
    quiet_beat(6);
    tick(3);

    // A fall of the marker lock ends it, and the lane relocks as after a restart
    marker_lock = 0;
    #1;
    if (quality_hold) fail("quality hold went on without marker lock");
    tick();
    marker_lock = 1;
    #1;
    if (quality_hold) fail("quality hold came back with the marker lock");
    tick();
    if (quality_alarm) fail("quality_alarm still set after the marker lock rose again");
    tick(2);
    drop_by_burst();
    if (!quality_hold) fail("a burst with CDR lock and marker lock did not start quality hold");

    // A marker in the cycle of a further drop leaves the lane held
    for (int b = 0; b < 4; b++) begin
      burst_beat(4);
      tick();
    end
    while (quality_ok) begin
      quiet_beat(6);
      tick();
    end
    quiet_beat(6);
    good_marker = 1;
    #1;
    if (!quality_hold) fail("a marker written while quality_ok was low ended quality hold");
    tick();
    good_marker = 0;

    // Only a marker 128 cycles or more after quality_ok was last low ends it
    quiet_beat(6);
    tick(126);
    good_marker = 1;
    #1;
    if (!quality_hold) fail("a marker 127 cycles after the last drop ended quality hold");
    tick();
    #1;
    if (quality_hold) fail("a good marker 128 cycles after the last drop did not end quality hold");
    if (!quality_alarm) fail("quality_alarm fell before the marker that ends the hold");
    tick();
    good_marker = 0;
    #1;
    if (quality_hold) fail("quality hold after its ending marker");
    if (quality_alarm) fail("quality_alarm still set after the lane left quality hold");
    quiet_beat(6);
    tick(3);

    // A dead input restarts the hunt and does not hold the lane
    for (int b = 0; b < 3; b++) begin
      dead_beat();
      tick();
    end
    if (quality_ok || !quality_restart) fail("a dead input did not restart the hunt");
    #1;
    if (quality_hold) fail("a dead input started quality hold");
    quiet_beat(6);
    tick(3);

    // So does a burst on a lane without marker lock, and one on a lane without CDR lock
    marker_lock = 0;
    for (int b = 0; b < 4; b++) begin
      burst_beat(4);
      tick();
    end
    if (quality_ok || !quality_restart) fail("a burst without marker lock did not restart the hunt");
    #1;
    if (quality_hold) fail("a burst without marker lock started quality hold");
    marker_lock = 1;
    quiet_beat(6);
    tick(3);
    cdr_lock = 0;
    for (int b = 0; b < 4; b++) begin
      burst_beat(4);
      tick();
    end
    if (quality_ok || !quality_restart) fail("a burst without CDR lock did not restart the hunt");
    #1;
    if (quality_hold) fail("a burst without CDR lock started quality hold");
    cdr_lock = 1;
    closed_thresh = 8'd28;
    energy_limit = 8'd48;
    bring_up();
  endtask

  // Hold beats with CDR lock from the cycle in which quality_ok drops until the lane is failed.
  // The lane is released by a marker after `release_after` hold beats when that is not zero.
  task automatic hold_until_failed(int release_after, output int beats);
    drop_by_burst();
    beats = 0;
    while (!failed && beats < 70000) begin
      if (release_after != 0 && beats == release_after) begin
        good_marker = 1;
        quiet_beat(6);
        tick();
        good_marker = 0;
        return;
      end
      quiet_beat(6);
      tick();
      beats++;
    end
  endtask

  task automatic case_quality_limit();
    int beats;
    $display("case: quality limit");
    // The bursts that start each hold stay below the MSE threshold at K = 8 too
    mse_thresh = 16'd1024;
    closed_thresh = 8'd0;
    energy_limit = 8'd0;
    burst_thresh = 8'd4;
    acq_timeout = 16'd0;
    quality_limit = 16'd400;
    do_reset();
    bring_up();

    // From a clear count, the lane is failed exactly 400 cycles after the hold's first cycle
    hold_until_failed(0, beats);
    $display("  quality limit 400: failed %0d cycles after the hold began", beats);
    if (beats != 400) fail($sformatf("quality limit 400 failed the lane after %0d hold beats", beats));
    if (!failed_event) fail("no failed_event with the quality-limit failure");
    if (!quality_timeout) fail("quality_timeout not set with the quality-limit failure");
    if (acq_failed) fail("acq_failed set by the quality limit");

    // It recovers after leaving the hold and a whole window of good health
    marker_beat();
    for (int b = 0; b < 3 * 16 + 8; b++) begin
      quiet_beat(6);
      tick();
    end
    if (failed || quality_timeout) fail("lane failed by the quality limit did not recover");

    // Good from one marker at the locked position to the next clears the count
    marker_beat();
    tick(20);
    marker_beat();
    hold_until_failed(250, beats);
    if (failed) fail("250 hold beats failed the lane under a limit of 400");

    // The marker that ended that hold starts a good run, and a beat without the good state
    // breaks it, so the next marker keeps the count and 150 more beats fail the lane
    good_other = 0;
    quiet_beat(6);
    tick();
    good_other = 1;
    tick(10);
    marker_beat();
    hold_until_failed(0, beats);
    if (beats != 150) fail($sformatf("count of 250 not kept: failed after %0d more hold beats", beats));
    marker_beat();
    bring_up();

    // Beats without CDR lock do not count. The lane stays acquiring while it is held, and the
    // limit fails an acquiring lane too.
    do_reset();
    healthy_inputs();
    good_other = 0;
    for (int b = 0; b < 4; b++) begin
      quiet_beat(6);
      tick();
    end
    drop_by_burst();
    for (int b = 0; b < 10; b++) begin
      quiet_beat(6);
      tick();
    end
    cdr_lock = 0;
    for (int b = 0; b < 100; b++) begin
      quiet_beat(6);
      tick();
    end
    if (failed) fail("hold beats without CDR lock counted towards the quality limit");
    cdr_lock = 1;
    beats = 0;
    while (!failed && beats < 1000) begin
      quiet_beat(6);
      tick();
      beats++;
    end
    if (beats != 390) fail($sformatf("acquiring lane failed %0d beats after CDR lock returned, expected 390",
                                     beats));
    if (!quality_timeout) fail("quality_timeout not set on an acquiring lane");

    // A zero limit turns the check off
    quality_limit = 16'd0;
    do_reset();
    bring_up();
    drop_by_burst();
    for (int b = 0; b < 1000; b++) begin
      quiet_beat(6);
      tick();
    end
    if (failed) fail("the quality limit fired with a zero limit");
    marker_beat();
    mse_thresh = 16'd64;
    closed_thresh = 8'd28;
    energy_limit = 8'd48;
    bring_up();
  endtask

  // A register write changes the threshold of a check from one beat to the next. Quiet traffic
  // fires no check under either value, so no drop and no failure may follow any write.
  task automatic case_threshold_writes();
    int errors_before;
    $display("case: threshold writes");
    errors_before = errors;
    closed_thresh = CLOSED_THRESH_DEFAULT;
    energy_limit = ENERGY_LIMIT_DEFAULT;
    burst_thresh = 8'(BURST_THRESH_DEFAULT);
    bad_marker_thresh = BAD_MARKER_THRESH_DEFAULT;
    mse_thresh = 16'd1024;
    acq_timeout = ACQ_TIMEOUT_DEFAULT;
    quality_limit = QUALITY_LIMIT_DEFAULT;
    do_reset();
    bring_up();
    settle_flat(4, 600);
    for (int w = 0; w < 7 * 12; w++) begin
      // The MSE threshold of zero fails an up lane at its window end, so it is written for one
      // beat only, and a beat later when the coming edge compares a window
      if (w % 7 == 4 && w % 3 == 0 && model_done_q) begin
        flat_beat(4);
        tick();
      end
      // Each threshold in turn goes to zero for a while and back, then to another value
      case (w % 7)
        0: closed_thresh = (w % 3 == 0) ? 8'd0 : (w % 3 == 1) ? CLOSED_THRESH_DEFAULT : 8'd40;
        1: energy_limit = (w % 3 == 0) ? 8'd0 : (w % 3 == 1) ? ENERGY_LIMIT_DEFAULT : 8'd90;
        2: burst_thresh = (w % 3 == 0) ? 8'd0 : (w % 3 == 1) ? 8'(BURST_THRESH_DEFAULT) : 8'd9;
        3: bad_marker_thresh = (w % 3 == 0) ? 4'd0 : (w % 3 == 1) ? BAD_MARKER_THRESH_DEFAULT : 4'd9;
        4: mse_thresh = (w % 3 == 0) ? 16'd0 : (w % 3 == 1) ? 16'd1024 : 16'd4000;
        5: acq_timeout = (w % 3 == 0) ? 16'd0 : (w % 3 == 1) ? ACQ_TIMEOUT_DEFAULT : 16'd5;
        default:
        quality_limit = (w % 3 == 0) ? 16'd0 : (w % 3 == 1) ? QUALITY_LIMIT_DEFAULT : 16'd3;
      endcase
      for (int b = 0; b < 12; b++) begin
        flat_beat(4);
        if (w % 7 == 4 && w % 3 == 0 && b == 1) mse_thresh = 16'd1024;
        tick();
        if (!quality_ok) fail($sformatf("threshold write %0d dropped quality_ok", w));
        if (failed) fail($sformatf("threshold write %0d failed the lane", w));
        if (errors > errors_before) break;
      end
      if (errors > errors_before) break;
    end
    mse_thresh = 16'd64;
    acq_timeout = 16'd0;
    quality_limit = 16'd0;
    closed_thresh = 8'd28;
    energy_limit = 8'd48;
    burst_thresh = 8'd4;
    bad_marker_thresh = 4'd3;
  endtask

  // A change of the MSE window under traffic drops the running window and starts a new one,
  // so a lane whose MSE is well below the threshold never fails on it
  task automatic case_window_change();
    int published;
    $display("case: MSE window changed under traffic");
    closed_thresh = 8'd28;
    energy_limit = 8'd48;
    burst_thresh = 8'd4;
    mse_thresh = 16'd64;
    mse_window_log2 = 4'd4;
    do_reset();
    bring_up();
    for (int w = 0; w < 6; w++) begin
      // Long, then short in mid-window, then back, a few beats apart or a whole window
      mse_window_log2 = (w % 3 == 0) ? 4'd10 : (w % 3 == 1) ? 4'd2 : 4'd4;
      published = 0;
      for (int b = 0; b < ((w % 2) ? 37 : 1100); b++) begin
        quiet_beat(6);
        tick();
        if (failed) begin
          fail($sformatf("window change %0d failed the lane", w));
          break;
        end
      end
    end
    if (mse == 0 || mse > 64) fail($sformatf("MSE %0d after the window changes, expected that of the traffic", mse));
    mse_window_log2 = 4'd4;
    tick(40);
    if (failed) fail("the last window change failed the lane");
  endtask

  task automatic case_random();
    int dark_left;
    int detector_span;
    $display("case: random traffic, %0d beats", RANDOM_BEATS);
    dark_left = 0;
    detector_span = int'(K);
    acq_timeout = 16'd150;
    for (int b = 0; b < int'(RANDOM_BEATS); b++) begin
      int kind;
      kind = rand_range(0, 99);
      healthy_inputs();
      if (kind < 70) quiet_beat(rand_range(0, 12));
      else if (kind < 80) burst_beat(rand_range(0, 16));
      else if (kind < 88) dead_beat();
      else if (kind < 95) quiet_beat(rand_range(0, 127));
      else noisy_beat(rand_range(0, 20));
      if (rand_range(0, 1) == 0) begin
        for (int k = 0; k < int'(K); k++) pd[k].err_prev = ERR_W'(rand_range(-12, 12));
      end
      // Detector sums mostly well inside the default limit (8 K a beat), with spells near it
      if (rand_range(0, 299) == 0) detector_span = int'(K) * rand_range(1, 12);
      detector = $bits(detector)'(rand_range(-detector_span, detector_span));
      pd_valid = rand_range(0, 99) < 97;
      signal_detect = rand_range(0, 999) < 997;
      cdr_lock = rand_range(0, 999) < 996;
      marker_lock = rand_range(0, 99) < 97;
      mapped = rand_range(0, 99) < 80;
      if (rand_range(0, 299) == 0) hold_failed = !hold_failed;
      good_marker = rand_range(0, 99) < 3;
      bad_marker  = !good_marker && rand_range(0, 99) < 4;
      if (rand_range(0, 4999) == 0) begin
        mse_window_log2 = 4'(rand_range(0, 7));
        soft_reset = 1;
      end else begin
        soft_reset = rand_range(0, 9999) == 0;
      end
      burst_thresh = (rand_range(0, 999) == 0) ? 8'(rand_range(0, 17)) : burst_thresh;
      closed_thresh = (rand_range(0, 999) == 0) ? 8'(rand_range(0, 40)) : closed_thresh;
      energy_limit = (rand_range(0, 999) == 0) ? 8'(rand_range(0, 120)) : energy_limit;
      excursion_limit = (rand_range(0, 999) == 0) ? 8'(rand_range(0, 255)) : excursion_limit;
      acq_timeout = (rand_range(0, 1999) == 0) ? 16'(rand_range(0, 300)) : acq_timeout;
      quality_limit = (rand_range(0, 1999) == 0) ? 16'(rand_range(0, 600)) : quality_limit;
      good_other = rand_range(0, 99) < 95;
      if (dark_left == 0 && rand_range(0, 1999) == 0) dark_left = rand_range(1, 400);
      if (dark_left > 0) begin
        dark_left--;
        cdr_lock = 0;
        signal_detect = rand_range(0, 1);
      end
      bad_marker_thresh = (rand_range(0, 999) == 0) ? 4'(rand_range(0, 6)) : bad_marker_thresh;
      mse_thresh = (rand_range(0, 999) == 0) ? 16'(rand_range(0, 2000)) : mse_thresh;
      if (rand_range(0, 9999) == 0) begin
        // Asynchronous reset in mid-traffic
        #2 rst_n = 0;
        #1;
        if (failed !== 1'b0 || quality_ok !== 1'b1 || mse !== '0 || failed_event !== 1'b0 ||
            quality_alarm !== 1'b0 || acq_failed !== 1'b0 || quality_restart !== 1'b0 ||
            quality_hold !== 1'b0 || quality_timeout !== 1'b0)
          fail("outputs not at their reset values during reset");
        tick(2);
        rst_n = 1;
      end
      tick();
    end
  endtask

  bit passed = 0;

  final begin
    if (!passed) $display("TEST FAILED");
  end

  initial begin
    model_reset();
    do_reset();
    model_on = 1;
    tick(2);
    case_mse_reference();
    case_causes();
    case_fast_detector();
    case_closed_eye();
    case_error_energy();
    case_excursion();
    case_acq_timeout();
    case_early_up();
    case_quality_hold();
    case_quality_limit();
    case_threshold_writes();
    case_window_change();
    case_random();
    tick(5);
    if (errors == 0) begin
      passed = 1;
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
