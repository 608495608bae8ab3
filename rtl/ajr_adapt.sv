// Adaptation sequencer of one lane: the shadow register set, the two datapath banks and the
// training sequence. Sign-sign LMS moves the shadow taps and slicer levels with fractional
// accumulators, the sixteen expected levels of the shadow are recomputed in a two-stage pipeline
// whenever alpha or a level changes, and a swap copies the shadow into the idle bank and flips
// the active bank in one edge, once the expected levels are fresh and the previous swap is at
// least the swap guard old. Software owns the shadow through bank_sw_own and commits it.
module ajr_adapt #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input logic clk,
    // The assertions use rst_n in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic soft_reset,

    input logic        lms_en,
    input logic        level_adapt_en,
    input logic [ 3:0] lms_shift,
    input logic [15:0] swap_interval,
    input logic        train_en,
    input logic        agc_en,
    input logic        cdr_en,

    input logic                  bank_sw_own,
    input logic                  bank_commit,
    input ajr_pkg::ajr_bank_wr_t bank_wr,

    input logic                             pd_valid,
    input logic                             pd_tag,
    input ajr_pkg::ajr_pd_pos_t [CFG.K-1:0] pd,
    input logic                             agc_settled,
    input logic                             cdr_lock,

    output ajr_pkg::ajr_bank_t  [1:0] banks,
    output logic                      active_sel,
    output logic                      swap_pending,
    output ajr_pkg::ajr_bank_t        shadow,
    output ajr_pkg::ajr_train_e       train_state,
    output logic                      agc_run,
    output logic                      cdr_run
);

  import ajr_pkg::*;

  localparam int unsigned NUM_TAPS = CFG.NUM_TAPS;
  localparam int unsigned MAIN_TAP = CFG.NUM_PRE;
  localparam int unsigned FIRST_PRE = CFG.NUM_PRE - 1;
  localparam int unsigned SWAP_GUARD = ajr_swap_guard(CFG);
  localparam int unsigned GUARD_W = $clog2(SWAP_GUARD + 1);
  localparam int unsigned GRAD_W = $clog2(CFG.K + 1) + 1;

  // The training sequence moves from ADAPT to TRACK after ADAPT_BEATS beats, and TRACK runs the
  // LMS TRACK_EXTRA_SHIFT steps slower
  localparam int unsigned ADAPT_BEATS = 8192;
  localparam int unsigned ADAPT_CNT_W = $clog2(ADAPT_BEATS);
  localparam int unsigned TRACK_EXTRA_SHIFT = 2;

  // LMS accumulators: coefficient and LMS_FRAC fractional bits, the fraction starting at one
  // half so the visible coefficient is the rounded accumulator
  localparam int unsigned LMS_FRAC = 15;
  localparam int unsigned ACC_W = TAP_W + LMS_FRAC;
  localparam int unsigned DELTA_W = ACC_W + 2;
  localparam logic [LMS_FRAC-1:0] FRAC_HALF = LMS_FRAC'(1 << (LMS_FRAC - 1));
  localparam logic signed [DELTA_W-1:0] ACC_MAX = DELTA_W'({1'b0, {(ACC_W - 1) {1'b1}}});
  localparam logic signed [DELTA_W-1:0] ACC_MIN = -ACC_MAX - 1;

  // Expected levels
  localparam int unsigned PRODUCT_W = LEVEL_W + ALPHA_W + 1;

  function automatic logic signed [PRODUCT_W-1:0] alpha_product(
      input logic [ALPHA_W-1:0] alpha, input logic signed [LEVEL_W-1:0] level);
    return PRODUCT_W'(level) * $signed(PRODUCT_W'({1'b0, alpha}));
  endfunction

  // L[a] + round(alpha * L[b] / 256), halves rounded up, saturated to EXP_W
  function automatic logic signed [EXP_W-1:0] expected_level(
      input logic signed [LEVEL_W-1:0] level, input logic signed [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W-1:0] scaled;
    logic signed [PRODUCT_W-1:0] sum;
    scaled = (product + PRODUCT_W'(1 << (ALPHA_W - 1))) >>> ALPHA_W;
    sum = scaled + PRODUCT_W'(level);
    if (sum > PRODUCT_W'((1 << (EXP_W - 1)) - 1)) begin
      return EXP_W'((1 << (EXP_W - 1)) - 1);
    end else if (sum < -PRODUCT_W'(1 << (EXP_W - 1))) begin
      return EXP_W'(-(1 << (EXP_W - 1)));
    end
    return EXP_W'(sum);
  endfunction

  function automatic ajr_bank_t default_bank();
    ajr_bank_t bank;
    bank = '0;
    bank.taps[MAIN_TAP] = TAP_ONE;
    bank.alpha = ALPHA_DEFAULT;
    for (int a = 0; a < NUM_LEVELS; a++) begin
      bank.levels[a] = LEVEL_DEFAULT[a];
    end
    for (int a = 0; a < NUM_LEVELS; a++) begin
      for (int b = 0; b < NUM_LEVELS; b++) begin
        bank.expected[4*a+b] =
            expected_level(LEVEL_DEFAULT[a], alpha_product(ALPHA_DEFAULT, LEVEL_DEFAULT[b]));
      end
    end
    return bank;
  endfunction

  localparam ajr_bank_t DEFAULT_BANK = default_bank();

  // Settings, registered at the lane boundary
  logic lms_setting;
  logic level_setting;
  logic [3:0] shift_setting;
  logic [15:0] interval_setting;
  logic train_setting;
  logic agc_setting;
  logic cdr_setting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_setting      <= 1'b0;
      level_setting    <= 1'b0;
      shift_setting    <= '0;
      interval_setting <= '0;
      train_setting    <= 1'b0;
      agc_setting      <= 1'b0;
      cdr_setting      <= 1'b0;
    end else begin
      lms_setting      <= lms_en;
      level_setting    <= level_adapt_en;
      shift_setting    <= lms_shift;
      interval_setting <= swap_interval;
      train_setting    <= train_en;
      agc_setting      <= agc_en;
      cdr_setting      <= cdr_en;
    end
  end

  // Training sequence
  logic [ADAPT_CNT_W-1:0] adapt_beats;
  logic lms_run;
  logic level_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_state <= TRAIN_IDLE;
      adapt_beats <= '0;
    end else if (soft_reset || !train_setting) begin
      train_state <= TRAIN_IDLE;
      adapt_beats <= '0;
    end else begin
      case (train_state)
        TRAIN_IDLE: train_state <= TRAIN_AGC;
        TRAIN_AGC: begin
          if (!agc_setting || agc_settled) begin
            train_state <= TRAIN_TIMING;
          end
        end
        TRAIN_TIMING: begin
          adapt_beats <= '0;
          if (!cdr_setting || cdr_lock) begin
            train_state <= TRAIN_ADAPT;
          end
        end
        TRAIN_ADAPT: begin
          if (cdr_setting && !cdr_lock) begin
            train_state <= TRAIN_TIMING;
          end else if (adapt_beats == '1) begin
            train_state <= TRAIN_TRACK;
          end else begin
            adapt_beats <= adapt_beats + 1'b1;
          end
        end
        TRAIN_TRACK: begin
          if (cdr_setting && !cdr_lock) begin
            train_state <= TRAIN_TIMING;
          end
        end
        default: train_state <= TRAIN_IDLE;
      endcase
    end
  end

  logic reached_agc;
  logic reached_timing;
  logic reached_adapt;

  assign reached_agc = train_state != TRAIN_IDLE;
  assign reached_timing = reached_agc && train_state != TRAIN_AGC;
  assign reached_adapt = reached_timing && train_state != TRAIN_TIMING;

  always_comb begin
    if (train_setting) begin
      agc_run   = agc_setting && reached_agc;
      cdr_run   = cdr_setting && reached_timing;
      lms_run   = lms_setting && reached_adapt && !soft_reset;
      level_run = level_setting && reached_adapt && !soft_reset;
    end else begin
      agc_run   = agc_setting;
      cdr_run   = cdr_setting;
      lms_run   = lms_setting && !soft_reset;
      level_run = level_setting && !soft_reset;
    end
  end

  // Gradients, from beats of the active bank only
  logic tap_grad_valid;
  logic level_grad_valid;
  // Gradients of the two fixed taps and of taps past NUM_TAPS are formed but never used
  // verilator lint_off UNUSEDSIGNAL
  logic signed [MAX_TAPS-1:0][GRAD_W-1:0] tap_grad;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [NUM_LEVELS-1:0][GRAD_W-1:0] level_grad;
  logic own_beat;

  assign own_beat = pd_valid && pd_tag == active_sel;

  ajr_adapt_lms #(
      .CFG(CFG)
  ) u_lms (
      .clk(clk),
      .rst_n(rst_n),
      .tap_use(own_beat && lms_run),
      .level_use(own_beat && level_run),
      .pd(pd),
      .tap_grad_valid(tap_grad_valid),
      .tap_grad(tap_grad),
      .level_grad_valid(level_grad_valid),
      .level_grad(level_grad)
  );

  // Step size, registered because it steers every accumulator's shifter
  logic [4:0] shift_sum;
  logic [3:0] step_shift;

  assign shift_sum = 5'(shift_setting) + ((train_setting && train_state == TRAIN_TRACK) ?
                                          5'(TRACK_EXTRA_SHIFT) : 5'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_shift <= '0;
    end else begin
      step_shift <= (shift_sum > 5'd15) ? 4'd15 : shift_sum[3:0];
    end
  end

  function automatic logic signed [ACC_W-1:0] lms_step(input logic signed [ACC_W-1:0] acc,
                                                       input logic signed [GRAD_W-1:0] grad,
                                                       input logic [3:0] shift);
    logic signed [DELTA_W-1:0] sum;
    sum = DELTA_W'(acc) + ((DELTA_W'(grad) <<< LMS_FRAC) >>> shift);
    if (sum > ACC_MAX) begin
      return ACC_MAX[ACC_W-1:0];
    end else if (sum < ACC_MIN) begin
      return ACC_MIN[ACC_W-1:0];
    end
    return ACC_W'(sum);
  endfunction

  // Swap control
  logic swap_want;
  logic swap_fire;
  logic guard_ok;
  logic fresh;
  logic lms_swap_en;
  logic lms_due;
  logic commit_pending;
  logic [GUARD_W-1:0] since_swap;
  logic [15:0] interval_beats;

  assign lms_swap_en = (lms_run || level_run) && !bank_sw_own;
  assign swap_want = bank_commit || commit_pending || (lms_due && lms_swap_en);
  assign guard_ok = 32'(since_swap) >= SWAP_GUARD - 1;
  assign swap_fire = swap_want && guard_ok && fresh;
  assign swap_pending = commit_pending || lms_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_swap <= GUARD_W'(SWAP_GUARD - 1);
      commit_pending <= 1'b0;
      lms_due <= 1'b0;
      interval_beats <= '0;
    end else begin
      if (swap_fire) begin
        since_swap <= '0;
      end else if (!guard_ok) begin
        since_swap <= since_swap + 1'b1;
      end

      if (swap_fire) begin
        commit_pending <= 1'b0;
      end else if (bank_commit) begin
        commit_pending <= 1'b1;
      end

      if (swap_fire || !lms_swap_en) begin
        lms_due <= 1'b0;
        interval_beats <= '0;
      end else if (!lms_due) begin
        interval_beats <= interval_beats + 1'b1;
        if (17'(interval_beats) + 17'd1 >= 17'(interval_setting)) begin
          lms_due <= 1'b1;
        end
      end
    end
  end

  // Shadow register set. A software write wins over an LMS update in the same edge.
  logic tap_apply;
  logic level_apply;
  logic signed [ACC_W-1:0] tap_acc[MAX_TAPS];
  logic signed [ACC_W-1:0] level_acc[NUM_LEVELS];
  logic [ALPHA_W-1:0] alpha;
  logic sw_tap;
  logic sw_alpha;
  logic sw_levels;

  assign tap_apply = tap_grad_valid && !bank_sw_own && !soft_reset;
  assign level_apply = level_grad_valid && !bank_sw_own && !soft_reset && !(swap_want && guard_ok);
  assign sw_tap = bank_wr.valid && bank_wr.kind == BANK_WR_TAP;
  assign sw_alpha = bank_wr.valid && bank_wr.kind == BANK_WR_ALPHA;
  assign sw_levels = bank_wr.valid && bank_wr.kind == BANK_WR_LEVELS;

  for (genvar j = 0; j < MAX_TAPS; j++) begin : g_tap
    if (j < NUM_TAPS && j != MAIN_TAP) begin : g_stored
      localparam bit ADAPTED = (j != FIRST_PRE);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tap_acc[j] <= {TAP_W'(0), FRAC_HALF};
        end else if (sw_tap && 32'(bank_wr.index) == j) begin
          tap_acc[j] <= {bank_wr.data[TAP_W-1:0], FRAC_HALF};
        end else if (ADAPTED && tap_apply) begin
          // Descent: sgn(err) * sgn(x) > 0 means the tap is too large
          tap_acc[j] <= lms_step(tap_acc[j], -tap_grad[j], step_shift);
        end
      end
    end else if (j == MAIN_TAP) begin : g_main
      assign tap_acc[j] = {TAP_ONE, LMS_FRAC'(0)};
    end else begin : g_unused
      assign tap_acc[j] = '0;
    end
  end

  for (genvar a = 0; a < NUM_LEVELS; a++) begin : g_level
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level_acc[a] <= {LEVEL_DEFAULT[a], FRAC_HALF};
      end else if (sw_levels) begin
        level_acc[a] <= {bank_wr.data[LEVEL_W*a+:LEVEL_W], FRAC_HALF};
      end else if (level_apply) begin
        level_acc[a] <= lms_step(level_acc[a], level_grad[a], step_shift);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha <= ALPHA_DEFAULT;
    end else if (sw_alpha) begin
      alpha <= bank_wr.data[ALPHA_W-1:0];
    end
  end

  // Visible shadow values
  logic signed [NUM_LEVELS-1:0][LEVEL_W-1:0] levels;

  for (genvar a = 0; a < NUM_LEVELS; a++) begin : g_visible_level
    assign levels[a] = level_acc[a][ACC_W-1:LMS_FRAC];
  end

  // Expected levels: products, then rounding, sums and saturation
  logic signed [NUM_LEVELS-1:0][PRODUCT_W-1:0] products;
  logic signed [NUM_LEVELS-1:0][LEVEL_W-1:0] product_levels;
  logic signed [NUM_EXPECTED-1:0][EXP_W-1:0] expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_LEVELS; b++) begin
        products[b] <= alpha_product(ALPHA_DEFAULT, LEVEL_DEFAULT[b]);
        product_levels[b] <= LEVEL_DEFAULT[b];
      end
      expected <= DEFAULT_BANK.expected;
    end else begin
      for (int b = 0; b < NUM_LEVELS; b++) begin
        products[b] <= alpha_product(alpha, levels[b]);
      end
      product_levels <= levels;
      for (int a = 0; a < NUM_LEVELS; a++) begin
        for (int b = 0; b < NUM_LEVELS; b++) begin
          expected[4*a+b] <= expected_level(product_levels[a], products[b]);
        end
      end
    end
  end

  // The expected levels are fresh from the second cycle after the last change of alpha or a level
  logic changed;
  logic changed_d1;
  logic [ALPHA_W-1:0] alpha_seen;
  logic signed [NUM_LEVELS-1:0][LEVEL_W-1:0] levels_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_seen <= ALPHA_DEFAULT;
      for (int a = 0; a < NUM_LEVELS; a++) begin
        levels_seen[a] <= LEVEL_DEFAULT[a];
      end
      changed_d1 <= 1'b0;
    end else begin
      alpha_seen  <= alpha;
      levels_seen <= levels;
      changed_d1  <= changed;
    end
  end

  assign changed = alpha != alpha_seen || levels != levels_seen;
  assign fresh   = !changed && !changed_d1;

  always_comb begin
    shadow = '0;
    for (int j = 0; j < MAX_TAPS; j++) begin
      shadow.taps[j] = tap_acc[j][ACC_W-1:LMS_FRAC];
    end
    shadow.alpha = alpha;
    shadow.levels = levels;
    shadow.expected = expected;
  end

  // Datapath banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      banks <= {DEFAULT_BANK, DEFAULT_BANK};
      active_sel <= 1'b0;
    end else if (swap_fire) begin
      banks[!active_sel] <= shadow;
      active_sel <= !active_sel;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  localparam int unsigned IN_FLIGHT = FFE_LATENCY + ajr_mlse_latency(CFG);
  localparam int unsigned IDLE_W = $clog2(IN_FLIGHT + 2);

  logic [1:0][IDLE_W-1:0] idle_beats;

  for (genvar i = 0; i < 2; i++) begin : g_idle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_beats[i] <= IDLE_W'(IN_FLIGHT + 1);
      end else if (active_sel == 1'(i)) begin
        idle_beats[i] <= '0;
      end else if (32'(idle_beats[i]) <= IN_FLIGHT) begin
        idle_beats[i] <= idle_beats[i] + 1'b1;
      end
    end
  end

  a_swap_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) swap_fire |=> !swap_fire [* SWAP_GUARD - 1]);

  a_bank_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_fire |-> 32'(idle_beats[!active_sel]) >= IN_FLIGHT);

  a_swap_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) swap_fire |-> fresh);

  a_main_tap :
  assert property (@(posedge clk) disable iff (!rst_n) shadow.taps[MAIN_TAP] == TAP_ONE &&
                   banks[0].taps[MAIN_TAP] == TAP_ONE && banks[1].taps[MAIN_TAP] == TAP_ONE);

  a_first_pre_software_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(sw_tap && 32'(bank_wr.index) == FIRST_PRE) |=> $stable(
      shadow.taps[FIRST_PRE]
  ));

  a_own_holds_lms :
  assert property (@(posedge clk) disable iff (!rst_n) bank_sw_own && !bank_wr.valid |=> $stable(
      shadow.taps
  ) && $stable(
      shadow.levels
  ));

  a_own_holds_lms_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bank_sw_own && !bank_commit && !commit_pending |-> !swap_fire);
`endif

endmodule
