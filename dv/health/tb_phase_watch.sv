// Phase watch testbench: directed walks, jitter and frequency offsets, and random traffic
// against a cycle model
module tb_phase_watch #(
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_BEATS = 300000
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = AJR_CFG_DEFAULT;
  localparam longint ONE_CODE = longint'(1) << STEP_FRAC;
  localparam longint LIMIT = longint'(PHASE_ALARM_CODES) * ONE_CODE;
  localparam longint STEP_MAX = 4 * ONE_CODE;
  localparam longint unsigned WATCHDOG = 2000000;
  localparam real PI = 3.14159265358979;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     soft_reset = 1'b0;
  logic                     tracking = 1'b0;
  logic                     cdr_lock = 1'b1;
  logic signed [STEP_W-1:0] step = '0;
  logic signed [STEP_W-1:0] common_step = '0;
  logic                     good_marker = 1'b0;
  logic                     marker_lock = 1'b0;
  logic                     armed;
  logic                     confirmed;
  logic                     alarm;
  logic                     alarm_held;

  ajr_phase_watch #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .tracking(tracking),
      .cdr_lock(cdr_lock),
      .step(step),
      .common_step(common_step),
      .good_marker(good_marker),
      .marker_lock(marker_lock),
      .armed(armed),
      .confirmed(confirmed),
      .alarm(alarm),
      .alarm_held(alarm_held)
  );

  always #5 clk = ~clk;

  int unsigned rng = SEED * 32'h9E37_79B9 + 32'h0BAD_F00D;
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
  longint unsigned alarms = 0;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Cycle model, written from the lane management chapter: the difference takes the lane's
  // step minus the common step of the cycle before, starts from zero at every good marker
  // of a tracking lane with CDR lock, and the alarm rises in the cycle after it passes the
  // limit. Losing the CDR lock disarms the watch, and the lane's position counts as confirmed
  // while the watch is armed or takes its snapshot.

  bit     m_armed;
  longint m_diff;
  bit     m_alarm;
  bit     m_held;
  longint m_common_q;
  bit     m_lock_q;

  function automatic void model_reset();
    m_armed = 0;
    m_diff = 0;
    m_alarm = 0;
    m_held = 0;
    m_common_q = 0;
    m_lock_q = 0;
  endfunction

  function automatic void model_step();
    longint next;
    bit over;
    bit snap;
    bit fire;
    next = m_diff + longint'(step) - m_common_q;
    over = next > LIMIT || next < -LIMIT;
    snap = good_marker && tracking && cdr_lock;
    fire = !soft_reset && tracking && cdr_lock && !snap && m_armed && over;
    if (soft_reset || !tracking || !cdr_lock) begin
      m_armed = 0;
      m_diff  = 0;
    end else if (snap) begin
      m_armed = 1;
      m_diff  = 0;
    end else if (fire) begin
      m_armed = 0;
      m_diff  = 0;
    end else begin
      m_diff = m_armed ? next : 0;
    end
    m_alarm = fire;
    if (soft_reset) m_held = 0;
    else if (fire) m_held = 1;
    else if (marker_lock && !m_lock_q) m_held = 0;
    m_lock_q = marker_lock;
    m_common_q = longint'(common_step);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  bit model_on = 0;

  always @(posedge clk) begin
    if (model_on) begin
      if (!rst_n) model_reset();
      else model_step();
      #1;
      if (armed !== m_armed) fail($sformatf("armed %b, model %b", armed, m_armed));
      if (alarm !== m_alarm) fail($sformatf("alarm %b, model %b", alarm, m_alarm));
      if (alarm_held !== m_held) fail($sformatf("alarm_held %b, model %b", alarm_held, m_held));
      if (confirmed !== (m_armed || (good_marker && tracking && cdr_lock)))
        fail($sformatf("confirmed %b, model %b", confirmed,
                       m_armed || (good_marker && tracking && cdr_lock)));
      if (alarm) alarms++;
    end
  end

  // Stimulus, applied away from the edge

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic logic signed [STEP_W-1:0] to_step(longint value);
    if (value > STEP_MAX) value = STEP_MAX;
    if (value < -STEP_MAX) value = -STEP_MAX;
    return STEP_W'(value);
  endfunction

  // One good marker with the lane locked and tracking
  task automatic snapshot_now();
    tracking = 1;
    cdr_lock = 1;
    marker_lock = 1;
    good_marker = 1;
    tick();
    good_marker = 0;
  endtask

  // The restarted hunt drops the marker lock and the lane locks again
  task automatic relock();
    marker_lock = 0;
    tick(2);
    marker_lock = 1;
    tick();
  endtask

  // The lane's phase follows the common phase plus `offset` codes, a real path
  // sampled each beat, so its step is the common step plus the change of the offset
  real path_last;

  task automatic follow(int beats, real common_codes, real ppm_codes, real amp_codes,
                        real period_beats, real drift_codes, output int fired_at);
    real offset;
    longint lane_step;
    fired_at = -1;
    path_last = 0.0;
    for (int b = 0; b < beats; b++) begin
      offset = amp_codes * $sin(2.0 * PI * real'(b) / period_beats) + drift_codes * real'(b);
      common_step = to_step(longint'((common_codes + ppm_codes) * real'(ONE_CODE)));
      lane_step = longint'((common_codes + ppm_codes + offset - path_last) * real'(ONE_CODE));
      step = to_step(lane_step);
      path_last = offset;
      tick();
      if (alarm && fired_at < 0) fired_at = b;
    end
  endtask

  // Directed cases

  task automatic case_walk_exact();
    int beats;
    $display("case: a steady walk of 6,554 LSB (0.1 code) per beat");
    tracking = 1;
    common_step = '0;
    step = '0;
    tick(2);
    snapshot_now();
    step = STEP_W'(6554);
    beats = 0;
    while (!alarm && beats < 400) begin
      tick();
      beats++;
    end
    // 320 * 6554 is the first multiple above 32 codes, and the alarm rises with it
    $display("  alarm %0d beats after the walk started", beats);
    if (beats != 320) fail($sformatf("walk alarm after %0d beats, expected 320", beats));
    if (!alarm_held) fail("alarm not held");
    step = '0;
    tick(50);
    if (!alarm_held) fail("held alarm cleared without a marker lock");
    if (alarm) fail("alarm fired again before a new snapshot");
    // The lane relocks: the marker lock falls with the restarted hunt and rises again
    marker_lock = 0;
    tick(3);
    marker_lock = 1;
    tick();
    if (alarm_held) fail("held alarm not cleared by the marker lock");
    marker_lock = 0;
  endtask

  task automatic case_common_delay();
    $display("case: the common step counts one beat late, as the reference phase takes it");
    snapshot_now();
    // The lane and the reference move together: the lane's step shows in the beat after the
    // common step does
    for (int b = 0; b < 2000; b++) begin
      common_step = STEP_W'(longint'(((b % 7) - 3)) * ONE_CODE);
      step = STEP_W'(longint'((((b + 6) % 7) - 3)) * ONE_CODE);
      tick();
      if (alarm) fail("alarm on a lane that follows the common phase");
    end
    common_step = '0;
    step = '0;
    tick(2);
  endtask

  task automatic case_tolerance();
    int fired_at;
    $display("case: 0.2 UIpp of relative jitter and a 200 ppm offset never alarm");
    // 0.2 UIpp is 12.8 codes peak to peak. 200 ppm at P = 160 is 2.05 codes per beat of
    // common step, and a 1 ppm error between lane and common is 0.0102 codes per beat over
    // a marker period of 4,096 beats (42 codes), so an error that large would alarm
    snapshot_now();
    follow(4096, 2.048, 0.0, 6.4, 830.0, 0.0, fired_at);
    if (fired_at >= 0) fail($sformatf("jitter alarm after %0d beats", fired_at));
    snapshot_now();
    follow(4096, -2.048, 0.0, 6.4, 97.0, 0.0, fired_at);
    if (fired_at >= 0) fail($sformatf("fast jitter alarm after %0d beats", fired_at));
    // 200 ppm at P = 32, the lane following it while the marker snapshots every 4,096 beats
    for (int m = 0; m < 4; m++) begin
      snapshot_now();
      follow(4095, 0.4096, 0.0, 6.4, 830.0, 0.0, fired_at);
      if (fired_at >= 0) fail($sformatf("alarm in marker period %0d", m));
    end
    // A walk of 0.02 codes per beat on top of the jitter alarms before it reaches 39 codes
    snapshot_now();
    follow(3000, 0.4096, 0.0, 6.4, 830.0, 0.02, fired_at);
    $display("  walk of 0.02 codes per beat under jitter: alarm after %0d beats", fired_at);
    if (fired_at < 0 || fired_at > 1950) fail("walk under jitter not caught");
    common_step = '0;
    step = '0;
    tick(2);
  endtask

  task automatic case_jump();
    int fired_at;
    $display("case: a jump of one UI ramped over 8 beats alarms within the ramp");
    snapshot_now();
    fired_at = -1;
    common_step = '0;
    for (int b = 1; b <= 12; b++) begin
      step = STEP_W'(-4 * ONE_CODE);
      tick();
      if (alarm && fired_at < 0) fired_at = b;
    end
    $display("  4 codes per beat: alarm with step %0d", fired_at);
    // The ninth step of 4 codes is the first to pass 32 codes
    if (fired_at != 9) fail($sformatf("jump alarm with step %0d, expected 9", fired_at));
    step = '0;
    tick(2);
  endtask

  task automatic case_not_tracking();
    $display("case: a lane that does not track never alarms and needs a new snapshot");
    relock();
    if (alarm_held) fail("held alarm not cleared by the relock");
    snapshot_now();
    tracking = 0;
    // Not tracking, the lane's step is the common step of the beat before, but even a
    // different step must not count
    common_step = STEP_W'(ONE_CODE);
    step = STEP_W'(-ONE_CODE);
    tick(200);
    if (alarm || alarm_held) fail("alarm on a lane that is not tracking");
    tracking = 1;
    tick(200);
    if (alarm) fail("alarm after tracking resumed without a snapshot");
    common_step = '0;
    step = '0;
    tick(2);
    // A good marker of a lane that is not tracking is no snapshot
    tracking = 0;
    good_marker = 1;
    tick();
    good_marker = 0;
    tracking = 1;
    step = STEP_W'(4 * ONE_CODE);
    tick(40);
    if (alarm || alarm_held) fail("alarm without a snapshot taken while tracking");
    step = '0;
    tick(2);
  endtask

  task automatic case_lock_loss();
    $display("case: a lane that loses CDR lock is disarmed and unconfirmed until a marker with lock");
    relock();
    snapshot_now();
    tick();
    if (!armed || !confirmed) fail("watch not armed by a marker taken with CDR lock");
    // The lane walks a whole UI while the lock is down: no alarm, since the watch is disarmed
    cdr_lock = 0;
    common_step = '0;
    step = STEP_W'(4 * ONE_CODE);
    tick(16);
    step = '0;
    if (armed || confirmed) fail("watch still armed or confirmed without CDR lock");
    if (alarm_held) fail("alarm from a disarmed watch");
    // A good marker without the lock neither arms nor confirms
    good_marker = 1;
    #1;
    if (confirmed) fail("marker taken without CDR lock confirms the position");
    tick();
    good_marker = 0;
    if (armed) fail("marker taken without CDR lock arms the watch");
    // The lock rises again: still unconfirmed until the next good marker
    cdr_lock = 1;
    tick(300);
    if (armed || confirmed) fail("position confirmed by the lock rising alone");
    good_marker = 1;
    #1;
    if (!confirmed) fail("good marker with CDR lock does not confirm in its own cycle");
    tick();
    good_marker = 0;
    if (!armed || !confirmed) fail("watch not armed after the marker that followed the relock");
    // Armed again, the watch compares from that marker
    step = STEP_W'(4 * ONE_CODE);
    tick(9);
    step = '0;
    if (!alarm_held) fail("walk after the relock not caught");
    tick(2);
  endtask

  task automatic case_soft_reset();
    $display("case: soft reset clears the watch and the held alarm");
    snapshot_now();
    step = STEP_W'(4 * ONE_CODE);
    while (!alarm) tick();
    step = '0;
    soft_reset = 1;
    tick();
    soft_reset = 0;
    if (alarm_held) fail("held alarm survived the soft reset");
    tick(5);
  endtask

  task automatic case_random();
    longint walk;
    int walk_left;
    $display("case: random traffic, %0d beats", RANDOM_BEATS);
    walk = 0;
    walk_left = 0;
    for (int b = 0; b < int'(RANDOM_BEATS); b++) begin
      longint noise;
      if (walk_left == 0 && rand_range(0, 999) == 0) begin
        walk = longint'(rand_range(-40000, 40000));
        walk_left = rand_range(10, 2000);
      end
      noise = longint'(rand_range(-20000, 20000));
      common_step = to_step(longint'(rand_range(-300000, 300000)));
      step = to_step(longint'(common_step) + noise + (walk_left > 0 ? walk : 0));
      if (rand_range(0, 99) == 0) step = to_step(longint'(rand_range(-262144, 262144)));
      if (walk_left > 0) walk_left--;
      good_marker = rand_range(0, 499) == 0;
      if (rand_range(0, 199) == 0) marker_lock = !marker_lock;
      if (rand_range(0, 999) == 0) tracking = !tracking;
      if (rand_range(0, 1499) == 0) cdr_lock = !cdr_lock;
      else if (!cdr_lock && rand_range(0, 99) == 0) cdr_lock = 1;
      else if (!tracking && rand_range(0, 49) == 0) tracking = 1;
      soft_reset = rand_range(0, 19999) == 0;
      if (rand_range(0, 49999) == 0) begin
        #2 rst_n = 0;
        #1;
        if (armed !== 1'b0 || alarm !== 1'b0 || alarm_held !== 1'b0 ||
            confirmed !== (good_marker && tracking && cdr_lock))
          fail("outputs not at their reset values during reset");
        tick(2);
        rst_n = 1;
      end
      tick();
    end
    good_marker = 0;
    soft_reset = 0;
    $display("  %0d alarms in the random run", alarms);
    if (alarms < 20) fail("random run raised too few alarms to exercise the watch");
  endtask

  bit passed = 0;

  final begin
    if (!passed) $display("TEST FAILED");
  end

  initial begin
    model_reset();
    rst_n = 0;
    tick(3);
    rst_n = 1;
    model_on = 1;
    tick(2);
    case_walk_exact();
    case_common_delay();
    case_tolerance();
    case_jump();
    case_not_tracking();
    case_lock_loss();
    case_soft_reset();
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
