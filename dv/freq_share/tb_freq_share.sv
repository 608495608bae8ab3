// Frequency sharing testbench: election, handoff, expiry and transfer against a cycle model
module tb_freq_share #(
    parameter int unsigned SEED = 1,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned RANDOM_BEATS = 300000
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(NUM_LANES, 160, 12);
  localparam int unsigned NUM_PHYS = NUM_LANES + 1;
  localparam longint unsigned WATCHDOG = 800000;
  localparam int ONE_CODE = 1 << STEP_FRAC;
  localparam int LIMIT = ONE_CODE / 256;
  localparam int FOUR_CODES = 4 * ONE_CODE;
  localparam int SETTLE = 64;
  localparam int EXPIRY = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;
  logic [PHYS_W-1:0] pref_master = PHYS_NONE;
  logic [3:0] transfer_shift = 4'd8;
  logic [NUM_PHYS-1:0] healthy = '0;
  logic [NUM_PHYS-1:0] tracking = '0;
  logic signed [NUM_PHYS-1:0][INTEG_W-1:0] integrator = '0;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] step = '0;
  logic [NUM_PHYS-1:0] watch_armed = '0;
  logic signed [STEP_W-1:0] freq;
  logic freq_valid;
  logic signed [STEP_W-1:0] transfer;
  logic signed [STEP_W-1:0] common_step;
  logic [PHYS_W-1:0] master;
  logic master_valid;
  logic master_change;
  logic [PI_W-1:0] ref_pi_code;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] lane_freq;
  logic [NUM_PHYS-1:0] lane_freq_valid;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] lane_transfer;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] lane_common_step;

  ajr_freq_share #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .pref_master(pref_master),
      .transfer_shift(transfer_shift),
      .healthy(healthy),
      .tracking(tracking),
      .integrator(integrator),
      .step(step),
      .watch_armed(watch_armed),
      .freq(freq),
      .freq_valid(freq_valid),
      .transfer(transfer),
      .common_step(common_step),
      .master(master),
      .master_valid(master_valid),
      .master_change(master_change),
      .ref_pi_code(ref_pi_code),
      .lane_freq(lane_freq),
      .lane_freq_valid(lane_freq_valid),
      .lane_transfer(lane_transfer),
      .lane_common_step(lane_common_step)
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

  function automatic int chance_sign();
    return (rand32() % 2) ? 1 : -1;
  endfunction

  int errors = 0;
  longint unsigned cycle = 0;
  bit passed = 0;

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  final begin
    if (!passed) $display("TEST FAILED");
  end

  // Cycle model, written from the frequency-sharing rules

  int m_master;
  bit m_valid;
  int m_settle;
  bit m_gate;
  int m_delta;
  int m_freq;
  bit m_freq_valid;
  int m_dark;
  int m_common;
  longint m_phase;
  bit m_change;
  bit model_on = 0;

  function automatic void model_reset();
    m_master = 0;
    m_valid = 0;
    m_settle = 0;
    m_gate = 0;
    m_delta = 0;
    m_freq = 0;
    m_freq_valid = 0;
    m_dark = 0;
    m_common = 0;
    m_phase = 0;
    m_change = 0;
  endfunction

  function automatic bit candidate(int p);
    return healthy[p] && tracking[p];
  endfunction

  function automatic bit model_keep();
    return m_valid && candidate(m_master);
  endfunction

  // The gate of a beat is decided in the beat before, from the master elected for it
  function automatic bit model_gate();
    return m_gate;
  endfunction

  function automatic int clamp(int value, int bound);
    if (value > bound) return bound;
    if (value < -bound) return -bound;
    return value;
  endfunction

  function automatic void model_check();
    int expected_transfer;
    if (!rst_n) begin
      if (freq !== '0 || freq_valid || master_valid || transfer !== '0 || ref_pi_code !== '0 ||
          common_step !== '0 || master_change || lane_freq !== '0 || lane_freq_valid !== '0 ||
          lane_transfer !== '0 || lane_common_step !== '0)
        fail("outputs not at their reset values during reset");
      return;
    end
    expected_transfer = model_gate() ? m_delta : 0;
    if (int'(transfer) != expected_transfer)
      fail($sformatf("transfer %0d, model %0d", transfer, expected_transfer));
    if (int'(freq) != m_freq) fail($sformatf("freq %0d, model %0d", freq, m_freq));
    if (freq_valid !== m_freq_valid)
      fail($sformatf("freq_valid %b, model %b", freq_valid, m_freq_valid));
    if (master_valid !== m_valid)
      fail($sformatf("master_valid %b, model %b", master_valid, m_valid));
    if (m_valid && int'(master) != m_master)
      fail($sformatf("master %0d, model %0d", master, m_master));
    if (master_change !== m_change)
      fail($sformatf("master_change %b, model %b", master_change, m_change));
    if (int'(common_step) != m_common)
      fail($sformatf("common_step %0d, model %0d", common_step, m_common));
    if (int'(ref_pi_code) != int'((m_phase >> STEP_FRAC) & 63))
      fail($sformatf("ref_pi_code %0d, model %0d", ref_pi_code, (m_phase >> STEP_FRAC) & 63));

    // Every lane's copies
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      if (int'($signed(lane_freq[p])) != m_freq)
        fail($sformatf("lane %0d: freq %0d, model %0d", p, lane_freq[p], m_freq));
      if (lane_freq_valid[p] !== m_freq_valid)
        fail($sformatf("lane %0d: freq_valid %b, model %b", p, lane_freq_valid[p], m_freq_valid));
      if (int'($signed(lane_transfer[p])) != expected_transfer)
        fail($sformatf("lane %0d: transfer %0d, model %0d", p, lane_transfer[p], expected_transfer));
      if (int'($signed(lane_common_step[p])) != m_common)
        fail($sformatf("lane %0d: common_step %0d, model %0d", p, lane_common_step[p], m_common));
    end
  endfunction

  // Without a master: the lowest tracking lane with a good marker, else the lowest tracking lane
  function automatic int followed_lane();
    for (int p = 0; p < int'(NUM_PHYS); p++) if (tracking[p] && watch_armed[p]) return p;
    for (int p = 0; p < int'(NUM_PHYS); p++) if (tracking[p]) return p;
    return 0;
  endfunction

  function automatic void model_step();
    bit keep;
    bit gate;
    int next_master;
    bit next_valid;
    int share;
    bit any_healthy;
    int applied;

    keep = model_keep();
    gate = model_gate();
    applied = gate ? m_delta : 0;

    // Election: keep a healthy master, else the preferred lane, else the lowest
    next_valid = 1;
    if (keep) next_master = m_master;
    else if (int'(pref_master) < int'(NUM_PHYS) && candidate(int'(pref_master)))
      next_master = int'(pref_master);
    else begin
      next_valid  = 0;
      next_master = 0;
      for (int p = int'(NUM_PHYS) - 1; p >= 0; p--) begin
        if (candidate(p)) begin
          next_valid  = 1;
          next_master = p;
        end
      end
    end
    m_change = (next_valid != m_valid) || (next_master != m_master);

    // Transfer for the next beat, from this beat's master integrator
    share = clamp(int'($signed(integrator[m_master])) >>> transfer_shift, LIMIT);
    if (share > 0 && m_freq > FOUR_CODES - 2 * LIMIT) share = 0;
    if (share < 0 && m_freq < -(FOUR_CODES - 2 * LIMIT)) share = 0;

    // Common step and reference phase
    m_phase = m_phase + m_common;
    if (keep) m_common = clamp(int'($signed(step[m_master])), FOUR_CODES);
    else if (|tracking) m_common = clamp(int'($signed(step[followed_lane()])), FOUR_CODES);
    else m_common = clamp(m_freq, FOUR_CODES);

    // Common frequency and expiry
    any_healthy = |healthy;
    if (!any_healthy && m_dark == EXPIRY - 1) begin
      m_freq = 0;
      m_freq_valid = 0;
    end else if (gate) begin
      m_freq = m_freq + applied;
      m_freq_valid = 1;
    end
    if (any_healthy) m_dark = 0;
    else if (m_dark < EXPIRY) m_dark++;

    if (m_change) m_settle = SETTLE - 1;
    else if (m_settle > 0) m_settle--;
    m_gate = enable && next_valid && candidate(next_master) && m_settle == 0;
    m_delta  = share;
    m_master = next_master;
    m_valid  = next_valid;
  endfunction

  // Lane plant: each tracking lane's integrator pulls towards its own
  // frequency less F, and gives back every transfer

  int true_freq  [NUM_PHYS];
  int plant_integ[NUM_PHYS];

  bit hand_steps = 0;

  function automatic void plant_drive();
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      integrator[p] = INTEG_W'(plant_integ[p]);
      if (hand_steps) continue;
      step[p] = STEP_W'(clamp(int'(freq) + plant_integ[p] + rand_range(-300, 300), FOUR_CODES));
      // Out-of-range steps now and then, which the common step must clamp
      if (rand_range(0, 499) == 0)
        step[p] = STEP_W'(chance_sign() * (FOUR_CODES + rand_range(1, ONE_CODE)));
    end
  endfunction

  function automatic void plant_step();
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      if (tracking[p]) begin
        plant_integ[p] += (true_freq[p] - seen_freq - plant_integ[p]) >>> 5;
        plant_integ[p] -= seen_transfer;
      end
    end
  endfunction

  // One beat: drive at the falling edge, check before the rising edge,
  // then let the model and the plant take the edge

  int seen_freq;
  int seen_transfer;
  int seen_common;

  task automatic beat();
    @(negedge clk);
    plant_drive();
    #3;
    if (model_on) model_check();
    seen_freq = int'(freq);
    seen_transfer = int'(transfer);
    seen_common = int'(common_step);
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
    if (model_on) begin
      if (!rst_n) model_reset();
      else model_step();
    end
    plant_step();
    // Callers change inputs only after the design has taken this edge
    #1;
  endtask

  task automatic beats(int n);
    repeat (n) beat();
  endtask

  task automatic reset_all();
    rst_n = 0;
    beats(2);
    rst_n = 1;
  endtask

  function automatic void set_all_freq(int value);
    for (int p = 0; p < int'(NUM_PHYS); p++) true_freq[p] = value;
  endfunction

  // Directed cases

  task automatic case_election();
    $display("case: election and preferred master");
    if (NUM_PHYS < 3) return;
    pref_master = PHYS_NONE;
    healthy = '0;
    tracking = '1;
    beats(3);
    if (master_valid) fail("master without a healthy lane");
    healthy = NUM_PHYS'(6);
    beats(2);
    if (!master_valid || master != 1) fail("lowest healthy lane was not elected");
    healthy = NUM_PHYS'(7);
    beats(2);
    if (master != 1) fail("healthy master lost its role");
    pref_master = 4'd2;
    beats(2);
    if (master != 1) fail("preferred lane took over from a healthy master");
    healthy = NUM_PHYS'(5);
    beats(2);
    if (master != 2) fail("preferred lane not elected after the master failed");
    healthy = NUM_PHYS'(1) << (NUM_PHYS - 1);
    pref_master = 4'd2;
    beats(2);
    if (master != NUM_PHYS - 1) fail("only healthy lane not elected");
    tracking[NUM_PHYS-1] = 0;
    beats(2);
    if (master_valid) fail("a lane that is not tracking stayed master");
    tracking = '1;
    pref_master = PHYS_NONE;
  endtask

  // The phase watch of a lane sums its own step minus the common step of the beat before. Before
  // F is valid and without a master, that sum must stay small for a lane with a good marker
  // while a lower lane is still pulling in, because the common phase follows the marked lane.
  int watch_sum;
  int watch_common_q;
  int watch_worst;

  task automatic watch_beats(int n, int lane, int partner_step, int pulling_step, bit check);
    bit reported = 0;
    for (int b = 0; b < n; b++) begin
      for (int p = 0; p < int'(NUM_PHYS); p++)
        step[p] = STEP_W'(partner_step + rand_range(-2000, 2000));
      step[0] = STEP_W'(pulling_step);
      beat();
      watch_sum += int'($signed(step[lane])) - watch_common_q;
      watch_common_q = seen_common;
      if (!check) continue;
      if (watch_sum > watch_worst) watch_worst = watch_sum;
      if (-watch_sum > watch_worst) watch_worst = -watch_sum;
      if (!reported && (watch_sum > 16 * ONE_CODE || watch_sum < -16 * ONE_CODE)) begin
        fail($sformatf("lane %0d moved %0d LSB against the common phase", lane, watch_sum));
        reported = 1;
      end
    end
  endtask

  task automatic case_follow_marked();
    int marked;
    int partner_step;
    $display("case: before F is valid the common phase follows a lane with a good marker");
    reset_all();
    marked = NUM_PHYS - 1;
    partner_step = -134218;
    healthy = '0;
    tracking = '1;
    watch_armed = '0;
    pref_master = PHYS_NONE;
    hand_steps = 1;
    watch_sum = 0;
    watch_common_q = 0;
    watch_worst = 0;

    // Lane 0 pulls in at 3 codes per beat against the partner, the others follow the partner
    watch_beats(20, marked, partner_step, 3 * ONE_CODE, 0);
    if (int'(common_step) != 3 * ONE_CODE) fail("common step does not follow lane 0 before any marker");

    // The highest lane takes a good marker, and its watch starts from zero
    watch_armed[marked] = 1'b1;
    watch_sum = 0;
    watch_beats(500, marked, partner_step, 3 * ONE_CODE, 1);
    if (freq_valid || master_valid) fail("F valid or a master during the case");

    // A lower lane takes a good marker too, and the common phase moves over to it
    if (NUM_PHYS > 2) begin
      watch_armed[1] = 1'b1;
      watch_beats(500, marked, partner_step, 3 * ONE_CODE, 1);
    end

    // With no good marker left the common phase follows lane 0 again
    watch_armed = '0;
    watch_beats(4, marked, partner_step, 3 * ONE_CODE, 0);
    if (int'(common_step) != 3 * ONE_CODE) fail("common step does not return to lane 0");

    // A healthy lane is master, whatever the markers say
    watch_armed[marked] = 1'b1;
    healthy[0] = 1'b1;
    beats(3);
    if (!master_valid || master != 0) fail("lane 0 not master once healthy");
    if (int'(common_step) != 3 * ONE_CODE) fail("common step does not follow the master");
    $display("  the marked lane's watch moved at most %0.2f codes (limit 16)",
             real'(watch_worst) / real'(ONE_CODE));
    hand_steps = 0;
    watch_armed = '0;
    healthy = '0;
  endtask

  task automatic case_handoff_during_step();
    int first_transfer;
    int held_freq;
    int last_transfer;
    int last_freq;
    $display("case: master fails during a frequency step");
    reset_all();
    set_all_freq(ONE_CODE);
    for (int p = 0; p < int'(NUM_PHYS); p++) plant_integ[p] = 0;
    transfer_shift = 4'd4;
    tracking = '1;
    healthy = '1;
    pref_master = PHYS_NONE;
    first_transfer = -1;
    for (int b = 0; b < 200; b++) begin
      beat();
      if (transfer != 0 && first_transfer < 0) first_transfer = b;
    end
    if (first_transfer < SETTLE - 1 || first_transfer > SETTLE + 1)
      fail($sformatf("first transfer after %0d beats", first_transfer));

    // Step of 2.048 codes per beat, then the master fails while F slews
    set_all_freq(134218);
    beats(300);
    if (!(int'(freq) > ONE_CODE && int'(freq) < 134218)) fail("F not slewing during the step");

    // Beat c, the first with the master down. Its transfer was decided in beat c - 1 and lands
    // in F and in every lane at the edge that ends beat c. The share is clamped here, so that
    // transfer is a full one and cannot pass as zero.
    healthy[0] = 0;
    last_transfer = int'(transfer);
    last_freq = int'(freq);
    if (last_transfer != LIMIT) fail($sformatf("transfer %0d in beat c, expected %0d", last_transfer, LIMIT));
    for (int p = 0; p < int'(NUM_PHYS); p++)
      if (int'($signed(lane_transfer[p])) != last_transfer) fail($sformatf("lane %0d: transfer in beat c", p));
    beat();
    held_freq = int'(freq);
    if (held_freq != last_freq + last_transfer) fail("the transfer of beat c did not land in F");
    if (!master_change || master != 1) fail("lane 1 not master from beat c + 1");

    // Beats c + 1 to c + 63 carry no transfer, and F holds until the edge that ends beat c + 64
    for (int b = 1; b < SETTLE; b++) begin
      if (transfer != 0) fail($sformatf("transfer in beat c + %0d", b));
      for (int p = 0; p < int'(NUM_PHYS); p++)
        if (lane_transfer[p] != 0) fail($sformatf("lane %0d: transfer in beat c + %0d", p, b));
      beat();
      if (int'(freq) != held_freq) fail($sformatf("F moved at the edge that ends beat c + %0d", b));
    end
    if (transfer == 0) fail("no transfer from the new master in beat c + 64");
    beat();
    if (int'(freq) == held_freq) fail("F did not move at the edge that ends beat c + 64");
    if (master != 1) fail("lane 1 should have taken over");
    beats(2000);
    if (int'(freq) < 134218 - 2 * LIMIT || int'(freq) > 134218 + 2 * LIMIT)
      fail($sformatf("F settled at %0d instead of 134218", freq));
    $display("  F settled at %0d after the handoff (target 134218)", freq);
    healthy[0] = 1;
  endtask

  // Every lane loses its health during a frequency step, before F has taken the step. Without
  // a master the common phase must follow a tracking lane, which runs at the new frequency,
  // rather than F, which still has the old one.
  task automatic case_no_master_during_step();
    int partner_step;
    int followed;
    $display("case: no healthy lane left while F lags a frequency step");
    reset_all();
    tracking = '1;
    healthy = '1;
    watch_armed = '0;
    pref_master = PHYS_NONE;
    transfer_shift = 4'd6;
    set_all_freq(0);
    beats(400);
    if (!freq_valid) fail("F not valid before the step");

    hand_steps = 1;
    partner_step = -67109;
    followed = (NUM_PHYS > 2) ? 2 : 0;
    watch_armed[followed] = 1'b1;
    healthy = '0;
    for (int b = 0; b < 200; b++) begin
      for (int p = 0; p < int'(NUM_PHYS); p++) step[p] = STEP_W'(partner_step + rand_range(-2000, 2000));
      beat();
      if (b >= 2 && int'(common_step) != int'($signed(step[followed])))
        fail($sformatf("common step %0d, the followed lane stepped %0d", common_step,
                         int'($signed(step[followed]))));
    end
    if (master_valid) fail("a master without a healthy lane");
    if (!freq_valid || int'(freq) < -LIMIT * 4) fail("F moved without a master");

    // With no lane tracking, F again
    tracking = '0;
    beats(3);
    if (int'(common_step) != int'(freq)) fail("common step not F with no lane tracking");
    hand_steps = 0;
    watch_armed = '0;
    tracking = '1;
    healthy = '1;
  endtask

  task automatic case_clamp();
    $display("case: transfer clamp");
    transfer_shift = 4'd0;
    healthy = '1;
    tracking = '1;
    set_all_freq(-3 * ONE_CODE);
    beats(200);
    if (int'(transfer) != -LIMIT)
      fail($sformatf("transfer %0d not clamped to %0d", transfer, -LIMIT));
    // Push F into its limit
    set_all_freq(-6 * ONE_CODE);
    beats(1500);
    if (int'(freq) < -FOUR_CODES) fail("F went past four codes");
    $display("  F held at %0d at the limit", freq);
    set_all_freq(0);
    transfer_shift = 4'd6;
    beats(3000);
  endtask

  task automatic case_expiry();
    $display("case: F expires after 8,192 beats without a healthy lane");
    healthy = '1;
    set_all_freq(ONE_CODE / 2);
    beats(1000);
    if (!freq_valid) fail("F not valid while lanes are healthy");
    healthy = '0;
    beats(EXPIRY - 2);
    healthy[3] = 1;
    beat();
    healthy = '0;
    beats(EXPIRY - 1);
    if (!freq_valid || freq == 0) fail("F expired early");
    beat();
    #1;
    if (freq_valid || freq != 0) fail("F not cleared after 8,192 dark beats");
    // Without F the common step follows a tracking lane (checked against the model in every
    // beat), and F when no lane tracks
    tracking = '0;
    beat();
    beat();
    #1;
    if (int'(common_step) != 0) fail("common step not F after expiry");
    tracking = '1;
    healthy  = '1;
  endtask

  task automatic case_random();
    $display("case: random health and frequency, %0d beats", RANDOM_BEATS);
    for (int b = 0; b < int'(RANDOM_BEATS); b++) begin
      if (rand_range(0, 199) == 0) healthy[rand_range(0, NUM_PHYS-1)] ^= 1'b1;
      if (rand_range(0, 399) == 0) tracking[rand_range(0, NUM_PHYS-1)] ^= 1'b1;
      if (rand_range(0, 299) == 0) watch_armed[rand_range(0, NUM_PHYS-1)] ^= 1'b1;
      if (rand_range(0, 4999) == 0) healthy = '0;
      if (rand_range(0, 999) == 0)
        pref_master = (rand_range(0, 3) == 0) ? PHYS_NONE : 4'(rand_range(0, 15));
      if (rand_range(0, 999) == 0) transfer_shift = 4'(rand_range(0, 15));
      if (rand_range(0, 1999) == 0) enable = !enable;
      if (rand_range(0, 999) == 0) set_all_freq(rand_range(-5 * ONE_CODE, 5 * ONE_CODE));
      if (rand_range(0, 99) == 0) true_freq[rand_range(0, NUM_PHYS-1)] += rand_range(-3000, 3000);
      if (rand_range(0, 19999) == 0) begin
        // Asynchronous reset in mid-traffic
        @(negedge clk);
        #2 rst_n = 0;
        #1;
        if (freq !== '0 || freq_valid || master_valid || transfer !== '0 || ref_pi_code !== '0 ||
            lane_freq !== '0 || lane_freq_valid !== '0 || lane_transfer !== '0)
          fail("outputs not at their reset values during reset");
        beats(2);
        rst_n = 1;
      end
      beat();
    end
    enable = 1'b1;
  endtask

  initial begin
    model_reset();
    set_all_freq(0);
    for (int p = 0; p < int'(NUM_PHYS); p++) plant_integ[p] = 0;
    rst_n = 0;
    beats(3);
    rst_n = 1;
    model_on = 1;
    case_election();
    case_follow_marked();
    case_handoff_during_step();
    case_no_master_during_step();
    case_clamp();
    case_expiry();
    case_random();
    beats(4);
    if (errors == 0) begin
      passed = 1;
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
