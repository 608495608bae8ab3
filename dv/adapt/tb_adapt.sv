// Adaptation sequencer unit test: shadow LMS against a reference, bank swaps, software
// ownership and commits, the training sequence and resets in mid-traffic
module tb_adapt
  import ajr_pkg::*;
#(
    parameter int unsigned SYMBOLS = 160,
    parameter int unsigned TAPS = 12,
    parameter int unsigned BEATS = 60000,
    localparam ajr_cfg_t CFG = ajr_cfg_small(8, SYMBOLS, TAPS),
    localparam int unsigned K = CFG.K
);

  localparam int unsigned GUARD = ajr_swap_guard(CFG);
  localparam int unsigned IN_FLIGHT = FFE_LATENCY + ajr_mlse_latency(CFG);
  localparam int unsigned MAIN = CFG.NUM_PRE;
  localparam int unsigned FIRST_PRE = CFG.NUM_PRE - 1;
  localparam int unsigned ADAPT_BEATS = 8192;
  localparam int FRAC = 15;
  localparam longint ACC_MAX = (64'sd1 << 22) - 1;
  localparam longint ACC_MIN = -(64'sd1 << 22);

  logic clk;
  logic rst_n;
  logic soft_reset;
  logic lms_en;
  logic level_adapt_en;
  logic [3:0] lms_shift;
  logic [15:0] swap_interval;
  logic train_en;
  logic agc_en;
  logic cdr_en;
  logic bank_sw_own;
  logic bank_commit;
  ajr_bank_wr_t bank_wr;
  logic pd_valid;
  logic pd_tag;
  ajr_pd_pos_t [K-1:0] pd;
  logic agc_settled;
  logic cdr_lock;

  ajr_bank_t [1:0] banks;
  logic active_sel;
  logic swap_pending;
  ajr_bank_t shadow;
  ajr_train_e train_state;
  logic agc_run;
  logic cdr_run;

  ajr_adapt #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .lms_en(lms_en),
      .level_adapt_en(level_adapt_en),
      .lms_shift(lms_shift),
      .swap_interval(swap_interval),
      .train_en(train_en),
      .agc_en(agc_en),
      .cdr_en(cdr_en),
      .bank_sw_own(bank_sw_own),
      .bank_commit(bank_commit),
      .bank_wr(bank_wr),
      .pd_valid(pd_valid),
      .pd_tag(pd_tag),
      .pd(pd),
      .agc_settled(agc_settled),
      .cdr_lock(cdr_lock),
      .banks(banks),
      .active_sel(active_sel),
      .swap_pending(swap_pending),
      .shadow(shadow),
      .train_state(train_state),
      .agc_run(agc_run),
      .cdr_run(cdr_run)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (BEATS + 20000) @(posedge clk);
    $display("ERROR: watchdog");
    $display("TEST FAILED");
    $fatal(1);
  end

  // Random numbers
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % longint'(longint'(high) - longint'(low) + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  int errors = 0;
  longint checks = 0;

  task automatic fail(string text);
    errors++;
    if (errors < 12) $display("ERROR t=%0t: %s", $time, text);
  endtask

  // Reference shadow: coefficient plus FRAC fractional bits, starting at one half
  longint m_tap[MAX_TAPS];
  longint m_level[NUM_LEVELS];
  int m_alpha;
  ajr_train_e m_state;
  int m_adapt_beats;

  // Gradients of the previous beat, applied in this one
  bit g_tap_valid;
  bit g_level_valid;
  int g_tap[MAX_TAPS];
  int g_level[NUM_LEVELS];

  // Settings as the design uses them: registered on entry, so one edge late
  typedef struct {
    bit lms;
    bit level;
    int shift;
    bit train;
    bit agc;
    bit cdr;
  } settings_t;
  settings_t held;
  int m_step;

  function automatic longint half();
    return 64'sd1 << (FRAC - 1);
  endfunction

  task automatic model_reset();
    for (int j = 0; j < MAX_TAPS; j++) m_tap[j] = (j == MAIN) ? (64 <<< FRAC) : half();
    for (int a = 0; a < NUM_LEVELS; a++)
      m_level[a] = (longint'(LEVEL_DEFAULT[a]) <<< FRAC) + half();
    m_alpha = int'(ALPHA_DEFAULT);
    m_state = TRAIN_IDLE;
    m_adapt_beats = 0;
    g_tap_valid = 0;
    g_level_valid = 0;
    held = '{default: 0};
    m_step = 0;
  endtask

  function automatic int visible(longint acc);
    return int'(acc >>> FRAC);
  endfunction

  function automatic longint lms_add(longint acc, int grad, int shift);
    longint sum = acc + ((longint'(grad) <<< FRAC) >>> shift);
    if (sum > ACC_MAX) return ACC_MAX;
    if (sum < ACC_MIN) return ACC_MIN;
    return sum;
  endfunction

  function automatic int sign_of(int value);
    return (value > 0) ? 1 : ((value < 0) ? -1 : 0);
  endfunction

  // Expected level of the specification: sat9(L[a] + round(alpha * L[b] / 256))
  function automatic int expected_level(int level_a, int level_b, int alpha);
    int value = level_a + ((alpha * level_b + 128) >>> 8);
    if (value > 255) return 255;
    if (value < -256) return -256;
    return value;
  endfunction

  function automatic bit reached_adapt(ajr_train_e state);
    return state == TRAIN_ADAPT || state == TRAIN_TRACK;
  endfunction

  // Model of one edge, from the inputs and outputs seen just before it
  task automatic model_edge(bit level_hold);
    bit tap_run;
    bit level_run;
    bit own;
    int shift;
    int grad_tap[MAX_TAPS];
    int grad_level[NUM_LEVELS];
    bit new_tap_valid;
    bit new_level_valid;

    // Step size in force in this beat, registered from the settings and state of the last beat
    shift  = m_step;
    m_step = held.shift + ((held.train && m_state == TRAIN_TRACK) ? 2 : 0);
    if (m_step > 15) m_step = 15;

    // Apply last beat's gradients, then software writes on top
    if (g_tap_valid && !bank_sw_own && !soft_reset) begin
      for (int j = 0; j < TAPS; j++) begin
        if (j != MAIN && j != FIRST_PRE) m_tap[j] = lms_add(m_tap[j], -g_tap[j], shift);
      end
    end
    if (g_level_valid && !bank_sw_own && !soft_reset && !level_hold) begin
      for (int a = 0; a < NUM_LEVELS; a++) m_level[a] = lms_add(m_level[a], g_level[a], shift);
    end
    if (bank_wr.valid) begin
      case (bank_wr.kind)
        BANK_WR_TAP: begin
          if (int'(bank_wr.index) < TAPS && int'(bank_wr.index) != MAIN) begin
            m_tap[bank_wr.index] = (longint'(byte_value(bank_wr.data[7:0])) <<< FRAC) + half();
          end
        end
        BANK_WR_ALPHA: m_alpha = int'(bank_wr.data[7:0]);
        BANK_WR_LEVELS: begin
          for (int a = 0; a < NUM_LEVELS; a++) begin
            m_level[a] = (longint'(byte_value(bank_wr.data[8*a+:8])) <<< FRAC) + half();
          end
        end
        default: ;
      endcase
    end

    // Gradients of this beat
    if (held.train) begin
      tap_run   = held.lms && reached_adapt(m_state) && !soft_reset;
      level_run = held.level && reached_adapt(m_state) && !soft_reset;
    end else begin
      tap_run   = held.lms && !soft_reset;
      level_run = held.level && !soft_reset;
    end
    own = pd_valid && pd_tag == active_sel;
    new_tap_valid = own && tap_run;
    new_level_valid = own && level_run;
    for (int j = 0; j < MAX_TAPS; j++) begin
      grad_tap[j] = 0;
      for (int k = 0; k < K; k++) begin
        grad_tap[j] += sign_of(byte_value(pd[k].err)) * (pd[k].x_sign[j] ? -1 : 1);
      end
    end
    for (int a = 0; a < NUM_LEVELS; a++) begin
      grad_level[a] = 0;
      for (int k = 0; k < K; k++) begin
        if (int'(pd[k].level) == a) grad_level[a] += sign_of(byte_value(pd[k].err));
      end
    end
    g_tap_valid = new_tap_valid;
    g_level_valid = new_level_valid;
    g_tap = grad_tap;
    g_level = grad_level;

    // Training sequence
    if (soft_reset || !held.train) begin
      m_state = TRAIN_IDLE;
      m_adapt_beats = 0;
    end else begin
      case (m_state)
        TRAIN_IDLE: m_state = TRAIN_AGC;
        TRAIN_AGC: if (!held.agc || agc_settled) m_state = TRAIN_TIMING;
        TRAIN_TIMING: begin
          m_adapt_beats = 0;
          if (!held.cdr || cdr_lock) m_state = TRAIN_ADAPT;
        end
        TRAIN_ADAPT: begin
          if (held.cdr && !cdr_lock) m_state = TRAIN_TIMING;
          else if (m_adapt_beats == ADAPT_BEATS - 1) m_state = TRAIN_TRACK;
          else m_adapt_beats++;
        end
        default: if (held.cdr && !cdr_lock) m_state = TRAIN_TIMING;
      endcase
    end

    // Settings of this beat, used from the next edge
    held.lms   = lms_en;
    held.level = level_adapt_en;
    held.shift = int'(lms_shift);
    held.train = train_en;
    held.agc   = agc_en;
    held.cdr   = cdr_en;
  endtask

  task automatic compare_shadow();
    checks++;
    for (int j = 0; j < MAX_TAPS; j++) begin
      int want = (j < TAPS) ? visible(m_tap[j]) : 0;
      if (byte_value(shadow.taps[j]) != want) begin
        fail($sformatf("shadow tap %0d is %0d, model %0d", j, byte_value(shadow.taps[j]), want));
      end
    end
    for (int a = 0; a < NUM_LEVELS; a++) begin
      if (byte_value(shadow.levels[a]) != visible(m_level[a])) begin
        fail($sformatf(
             "shadow level %0d is %0d, model %0d",
             a,
             byte_value(
                 shadow.levels[a]
             ),
             visible(
                 m_level[a]
             )
             ));
      end
    end
    if (int'(shadow.alpha) != m_alpha) fail("shadow alpha");
    if (train_state != m_state) fail($sformatf("train state %0d, model %0d", train_state, m_state));
  endtask

  function automatic int byte_value(logic [7:0] bits);
    logic signed [7:0] value;
    value = bits;
    return int'(value);
  endfunction

  function automatic int expected_value(logic [EXP_W-1:0] bits);
    logic signed [EXP_W-1:0] value;
    value = bits;
    return int'(value);
  endfunction

  function automatic bit expected_ok(ajr_bank_t bank);
    for (int a = 0; a < NUM_LEVELS; a++) begin
      for (int b = 0; b < NUM_LEVELS; b++) begin
        if (expected_value(
                bank.expected[4*a+b]
            ) != expected_level(
                byte_value(bank.levels[a]), byte_value(bank.levels[b]), int'(bank.alpha)
            )) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction

  // Observed swap timing and bank contents
  ajr_bank_t shadow_before;
  ajr_bank_t banks_before[2];
  bit active_before;
  int since_swap;
  int stable_beats;
  bit commit_waiting;
  int swaps;
  int commit_swaps;
  int lms_swaps;
  bit owned;

  // Beats in flight with the bank they entered with
  typedef struct {
    bit tag;
    ajr_bank_t bank;
  } flight_t;
  flight_t flight[$];

  task automatic observe_edge();
    bit swapped;
    bit may_swap;
    swapped  = active_sel != active_before;
    may_swap = since_swap >= GUARD - 1 && stable_beats >= 2;

    if (swapped) begin
      swaps++;
      // Software ownership holds off every swap but its own commit
      if (owned && !commit_waiting) fail("LMS swap while software owns the shadow");
      if (since_swap < GUARD - 1) fail($sformatf("swaps %0d beats apart", since_swap + 1));
      if (banks[active_sel] != shadow_before) fail("swapped bank differs from the shadow");
      if (banks[!active_sel] != banks_before[!active_sel]) fail("previous bank changed in a swap");
      if (!expected_ok(banks[active_sel])) fail("expected levels of the new bank are stale");
      if (commit_waiting) commit_swaps++;
      else lms_swaps++;
      commit_waiting = 0;
      since_swap = 0;
    end else begin
      if (banks[0] != banks_before[0] || banks[1] != banks_before[1]) begin
        fail("bank written without a swap");
      end
      // A pending commit swaps at the first beat that the spacing and fresh levels allow
      if (commit_waiting && may_swap) fail("commit not taken at the first allowed beat");
      since_swap++;
    end
  endtask

  // Stimulus state
  int phase_beats;
  bit sw_phase;

  task automatic drive_inputs(int beat);
    // Detector positions
    pd_valid = chance(90);
    for (int k = 0; k < K; k++) begin
      pd[k].level = 2'(next_random());
      pd[k].level_prev = 2'(next_random());
      pd[k].err = ERR_W'(chance(10) ? 0 : random_range(-20, 20));
      pd[k].err_prev = ERR_W'(random_range(-20, 20));
      pd[k].value = EQ_W'(next_random());
      pd[k].x_sign = MAX_TAPS'(next_random());
    end

    // Configuration in phases
    if (phase_beats == 0) begin
      phase_beats = random_range(200, 3000);
      lms_en = chance(75);
      level_adapt_en = chance(60);
      lms_shift = 4'(random_range(0, 9));
      swap_interval = 16'(chance(30) ? random_range(0, GUARD) : random_range(GUARD, 400));
      train_en = chance(40);
      agc_en = chance(80);
      cdr_en = chance(80);
      sw_phase = chance(30);
    end
    phase_beats--;

    agc_settled = chance(train_en ? 5 : 50) ? !agc_settled : agc_settled;
    cdr_lock = chance(1) ? !cdr_lock : cdr_lock;
    soft_reset = (beat % 4000 > 3950);

    // Software: take the shadow, write it, commit, release
    bank_wr = '0;
    bank_commit = 1'b0;
    if (sw_phase) begin
      bank_sw_own = 1'b1;
      if (chance(8)) begin
        bank_wr.valid = 1'b1;
        bank_wr.kind  = ajr_bank_wr_kind_e'(random_range(0, 2));
        bank_wr.index = 4'(random_range(0, 15));
        bank_wr.data  = 32'(next_random());
      end else if (chance(1)) begin
        bank_commit = 1'b1;
      end
      if (phase_beats == 1) bank_sw_own = 1'b0;
    end else begin
      bank_sw_own = 1'b0;
      // Writes while LMS runs, some in the cycle of an LMS update of the same register
      if (chance(1)) begin
        bank_wr.valid = 1'b1;
        bank_wr.kind  = ajr_bank_wr_kind_e'(random_range(0, 2));
        bank_wr.index = 4'(random_range(0, 15));
        bank_wr.data  = 32'(next_random());
      end else if (chance(1)) begin
        bank_commit = 1'b1;
      end
    end
  endtask

  // Beat tags seen by the datapath: the slicer returns the tag of the beat two edges later
  bit tag_delay[2];

  task automatic run(int beats, bit reset_mid);
    for (int beat = 0; beat < beats; beat++) begin
      bit level_hold;
      bit stable_now;
      @(negedge clk);
      drive_inputs(beat);
      pd_tag = tag_delay[1];
      if (reset_mid && beat == beats / 2) rst_n = 1'b0;
      if (reset_mid && beat == beats / 2 + 2) rst_n = 1'b1;
      #1;

      // Values just before the edge
      shadow_before = shadow;
      banks_before[0] = banks[0];
      banks_before[1] = banks[1];
      active_before = active_sel;
      // The level hold is internal: it lasts while a swap is due
      level_hold = dut.swap_want && dut.guard_ok;
      if (bank_commit) commit_waiting = 1;
      owned = bank_sw_own;

      @(posedge clk);
      tag_delay[1] = tag_delay[0];
      tag_delay[0] = active_sel;
      if (!rst_n) begin
        model_reset();
        commit_waiting = 0;
        since_swap = GUARD;
        stable_beats = 2;
        flight.delete();
        #1;
        continue;
      end
      model_edge(level_hold);
      #1;
      compare_shadow();
      observe_edge();

      // Freshness: alpha and levels unchanged over the last two edges
      stable_now   = shadow.alpha == shadow_before.alpha && shadow.levels == shadow_before.levels;
      stable_beats = stable_now ? stable_beats + 1 : 0;
      if (stable_beats >= 2 && !expected_ok(shadow)) fail("shadow expected levels stale");

      // Every beat in flight finds its bank unchanged until it leaves
      flight.push_back('{tag: active_sel, bank: banks[active_sel]});
      if (flight.size() > IN_FLIGHT) begin
        flight_t oldest = flight.pop_front();
        checks++;
        if (banks[oldest.tag] != oldest.bank) fail("bank changed under a beat in flight");
      end

      // Main tap
      if (shadow.taps[MAIN] != TAP_ONE || banks[0].taps[MAIN] != TAP_ONE ||
          banks[1].taps[MAIN] != TAP_ONE) begin
        fail("main tap is not 64");
      end
    end
  endtask

  // Software ownership: LMS running, software holds the shadow through several guard periods,
  // writes it, commits, and the committed bank is exactly what it wrote
  task automatic ownership_test();
    ajr_bank_t written;
    @(negedge clk);
    lms_en = 1'b1;
    level_adapt_en = 1'b1;
    lms_shift = 4'd2;
    swap_interval = 16'd1;
    train_en = 1'b0;
    soft_reset = 1'b0;
    bank_commit = 1'b0;
    bank_wr = '0;
    pd_valid = 1'b1;
    // A commit from the phase before may still wait for the guard, and it
    // must land before software starts writing
    for (int i = 0; i < 3 * int'(GUARD) && swap_pending; i++) @(negedge clk);
    bank_sw_own = 1'b1;
    repeat (4) @(negedge clk);
    active_before = active_sel;
    for (int i = 0; i < 6 * int'(GUARD); i++) begin
      @(negedge clk);
      bank_wr = '0;
      if (i % 5 == 0) begin
        bank_wr.valid = 1'b1;
        bank_wr.kind  = ajr_bank_wr_kind_e'(i % 3);
        bank_wr.index = 4'(i % 16);
        bank_wr.data  = 32'(next_random());
      end
      @(posedge clk);
      #1;
      if (active_sel != active_before) fail("swap while software owns the shadow");
      active_before = active_sel;
    end
    @(negedge clk);
    bank_wr = '0;
    @(negedge clk);
    @(negedge clk);
    written = shadow;
    bank_commit = 1'b1;
    @(negedge clk);
    bank_commit = 1'b0;
    for (int i = 0; i < 3 * int'(GUARD) && swap_pending; i++) @(negedge clk);
    checks++;
    if (swap_pending) fail("commit never taken");
    if (banks[active_sel] != written) fail("committed bank differs from the software writes");
    bank_sw_own = 1'b0;
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    soft_reset = 1'b0;
    lms_en = 1'b0;
    level_adapt_en = 1'b0;
    lms_shift = 4'd8;
    swap_interval = 16'd256;
    train_en = 1'b0;
    agc_en = 1'b1;
    cdr_en = 1'b1;
    bank_sw_own = 1'b0;
    bank_commit = 1'b0;
    bank_wr = '0;
    pd_valid = 1'b0;
    pd_tag = 1'b0;
    pd = '0;
    agc_settled = 1'b0;
    cdr_lock = 1'b0;
    phase_beats = 0;
    sw_phase = 0;
    commit_waiting = 0;
    since_swap = GUARD;
    stable_beats = 2;
    swaps = 0;
    commit_swaps = 0;
    lms_swaps = 0;
    tag_delay[0] = 0;
    tag_delay[1] = 0;
    if ($value$plusargs("seed=%d", seed)) rng_state ^= longint'(seed) * 64'h9E37_79B9_7F4A_7C15;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run(BEATS, 1'b1);
    ownership_test();
    $display("checks %0d swaps %0d (commit %0d, lms %0d) errors %0d", checks, swaps, commit_swaps,
             lms_swaps, errors);
    if (errors == 0 && checks > longint'(BEATS) && commit_swaps > 10 && lms_swaps > 10) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
