// Lane front end: offset and gain correction in the input stage, and the digital AGC.
// Each sample is scaled by one gain factor per beat (trim times AGC gain, registered off the
// data path) and saturated to FE_W. Once per beat the factor is recoded into radix-4 digits
// and the offset is folded into a bias, so each sample only selects, inverts and adds six
// parts. The AGC sums the absolute output of every valid beat in a pipelined tree, compares
// the sum with target * P and integrates the scaled difference into a gain accumulator with
// eight fractional bits, whose integer part is the gain.
module ajr_frontend #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input logic clk,
    // Assertions read rst_n in disable iff, which lint reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic soft_reset,

    input logic                                                    adc_valid,
    input logic        [            CFG.P-1:0][ajr_pkg::ADC_W-1:0] adc_data,
    input logic signed [ajr_pkg::OFFSET_W-1:0]                     fe_offset,
    input logic        [  ajr_pkg::TRIM_W-1:0]                     fe_gain_trim,
    input logic                                                    agc_run,
    input logic        [                  7:0]                     agc_target,
    input logic        [                  3:0]                     agc_shift,

    output logic                                                   fe_valid,
    output logic        [            CFG.P-1:0][ajr_pkg::FE_W-1:0] fe_data,
    output logic        [  ajr_pkg::GAIN_W-1:0]                    agc_gain,
    output logic        [  ajr_pkg::GAIN_W-1:0]                    scale_factor,
    output logic signed [ajr_pkg::OFFSET_W-1:0]                    scale_offset,
    output logic                                                   agc_settled
);

  import ajr_pkg::*;

  localparam int unsigned P = CFG.P;

  // Data path widths
  localparam int unsigned FACTOR_W = GAIN_W;
  localparam int unsigned BIAS_W = OFFSET_W + FACTOR_W + 2;
  localparam int unsigned SCALED_W = BIAS_W + 1;
  localparam int unsigned DIGITS = FACTOR_W / 2 + 1;
  localparam int unsigned PART_W = ADC_W + 2;
  localparam int unsigned TRIMMED_W = TRIM_W + GAIN_W;
  localparam logic [FACTOR_W-1:0] FACTOR_MAX = '1;
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1 << GAIN_FRAC);

  // AGC widths and constants
  localparam int unsigned GROUP = 16;
  localparam int unsigned NUM_GROUPS = P / GROUP;
  localparam int unsigned MAG_W = FE_W;
  localparam int unsigned GROUP_SUM_W = MAG_W + $clog2(GROUP);
  localparam int unsigned SUM_W = MAG_W + $clog2(P);
  localparam int unsigned TARGET_W = 8 + $clog2(P);
  localparam int unsigned ERR_SUM_W = (SUM_W > TARGET_W ? SUM_W : TARGET_W) + 1;
  localparam int unsigned P_LOG2 = $clog2(P);
  localparam int unsigned LOOP_SCALE = 10 - P_LOG2;
  localparam int unsigned DELTA_W = ERR_SUM_W + LOOP_SCALE;
  localparam int unsigned ACC_FRAC = 8;
  localparam int unsigned ACC_W = GAIN_W + ACC_FRAC;
  localparam int unsigned ACC_SUM_W = (DELTA_W > ACC_W ? DELTA_W : ACC_W) + 2;
  localparam logic [ACC_W-1:0] ACC_ONE = ACC_W'(GAIN_ONE) << ACC_FRAC;
  localparam logic [ACC_W-1:0] ACC_MAX = '1;

  // Settle detector: blocks of SETTLE_BEATS valid beats, settled after
  // SETTLE_BLOCKS good blocks in a row
  localparam int unsigned SETTLE_BEATS = 8;
  localparam int unsigned SETTLE_BLOCKS = 8;
  localparam int unsigned SETTLE_TOL = 4;
  localparam int unsigned SETTLE_DROP = 8;
  localparam int unsigned BLOCK_W = ERR_SUM_W + $clog2(SETTLE_BEATS);
  localparam int unsigned BEAT_CNT_W = $clog2(SETTLE_BEATS);
  localparam int unsigned BLOCK_CNT_W = $clog2(SETTLE_BLOCKS + 1);
  localparam logic [BLOCK_W-1:0] BLOCK_TOL = BLOCK_W'(SETTLE_TOL * SETTLE_BEATS * P);
  localparam logic [BLOCK_W-1:0] BLOCK_DROP = BLOCK_W'(SETTLE_DROP * SETTLE_BEATS * P);

  // Settings, registered at the lane boundary
  logic signed [OFFSET_W-1:0] offset_setting;
  logic [TRIM_W-1:0] trim_setting;
  logic [7:0] target_setting;
  logic [3:0] shift_setting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_setting <= '0;
      trim_setting   <= TRIM_W'(1 << TRIM_FRAC);
      target_setting <= '0;
      shift_setting  <= '0;
    end else begin
      offset_setting <= fe_offset;
      trim_setting   <= fe_gain_trim;
      target_setting <= agc_target;
      shift_setting  <= agc_shift;
    end
  end

  // Gain factor, one per beat
  logic [FACTOR_W-1:0] factor;
  logic [TRIMMED_W-TRIM_FRAC-1:0] trimmed;

  assign trimmed = (TRIMMED_W - TRIM_FRAC)'((TRIMMED_W'(trim_setting) * TRIMMED_W'(agc_gain) +
                                             TRIMMED_W'(1 << (TRIM_FRAC - 1))) >> TRIM_FRAC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor <= GAIN_ONE;
    end else if (trimmed > (TRIMMED_W - TRIM_FRAC)'(FACTOR_MAX)) begin
      factor <= FACTOR_MAX;
    end else begin
      factor <= trimmed[FACTOR_W-1:0];
    end
  end

  // The gain and offset that the input stage applies in the next cycle, for the timing branch
  assign scale_factor = factor;
  assign scale_offset = offset_setting;

  // Scale and bias of the input stage. (x - offset) * G + 64 is formed as x * G + bias with
  // bias = 64 - offset * G, which keeps the offset subtraction off the per-sample path. G is
  // recoded once per beat into radix-4 digits (-2 to +2), so each sample only selects x or 2x
  // and inverts it per digit. The ones that complete the inversions go into the bias.
  typedef struct packed {
    logic [DIGITS-1:0] one;
    logic [DIGITS-1:0] two;
    logic [DIGITS-1:0] neg;
  } recoded_t;

  function automatic recoded_t recode(input logic [FACTOR_W-1:0] value);
    logic [FACTOR_W+1:0] bits;
    logic high;
    logic middle;
    logic low;
    recoded_t result;
    bits = {2'b00, value};
    for (int i = 0; i < DIGITS; i++) begin
      high = bits[2*i+1];
      middle = bits[2*i];
      low = (i == 0) ? 1'b0 : bits[2*i-1];
      result.one[i] = middle ^ low;
      result.two[i] = (high && !middle && !low) || (!high && middle && low);
      result.neg[i] = high && !(middle && low);
    end
    return result;
  endfunction

  function automatic logic signed [BIAS_W-1:0] inversion_ones(input logic [DIGITS-1:0] neg);
    logic signed [BIAS_W-1:0] ones;
    ones = '0;
    for (int i = 0; i < DIGITS; i++) begin
      ones[2*i] = neg[i];
    end
    return ones;
  endfunction

  localparam recoded_t RECODED_ONE = recode(GAIN_ONE);
  localparam logic signed [BIAS_W-1:0] BIAS_ONE = BIAS_W'(1 << (GAIN_FRAC - 1)) + inversion_ones(
      RECODED_ONE.neg
  );

  recoded_t digits;
  recoded_t next_digits;
  logic signed [BIAS_W-1:0] bias;

  assign next_digits = recode(factor);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      digits <= RECODED_ONE;
      bias   <= BIAS_ONE;
    end else begin
      digits <= next_digits;
      bias <= BIAS_W'(1 << (GAIN_FRAC - 1)) - BIAS_W'(offset_setting) * $signed(
          BIAS_W'({1'b0, factor})
      ) + inversion_ones(
          next_digits.neg
      );
    end
  end

  // Input stage
  logic [P-1:0][FE_W-1:0] corrected;

  for (genvar k = 0; k < P; k++) begin : g_sample
    logic signed [PART_W-1:0] sample;
    // An unpacked array keeps each part signed
    logic signed [PART_W-1:0] part[DIGITS];
    logic signed [SCALED_W-1:0] scaled;
    logic signed [SCALED_W-GAIN_FRAC-1:0] rounded;

    assign sample = PART_W'($signed(adc_data[k]));

    always_comb begin
      scaled = SCALED_W'(bias);
      for (int i = 0; i < DIGITS; i++) begin
        if (digits.one[i]) begin
          part[i] = sample;
        end else if (digits.two[i]) begin
          part[i] = sample <<< 1;
        end else begin
          part[i] = '0;
        end
        if (digits.neg[i]) begin
          part[i] = ~part[i];
        end
        scaled = scaled + (SCALED_W'(part[i]) <<< (2 * i));
      end
    end

    assign rounded = (SCALED_W - GAIN_FRAC)'(scaled >>> GAIN_FRAC);

    always_comb begin
      if (rounded > $signed((SCALED_W - GAIN_FRAC)'(2 ** (FE_W - 1) - 1))) begin
        corrected[k] = {1'b0, {(FE_W - 1) {1'b1}}};
      end else if (rounded < -$signed((SCALED_W - GAIN_FRAC)'(2 ** (FE_W - 1)))) begin
        corrected[k] = {1'b1, {(FE_W - 1) {1'b0}}};
      end else begin
        corrected[k] = rounded[FE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    fe_data <= corrected;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid <= 1'b0;
    end else begin
      fe_valid <= adc_valid && !soft_reset;
    end
  end

  // AGC group sums
  logic [NUM_GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;
  logic group_valid;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic [GROUP-1:0][MAG_W-1:0] magnitude;
    logic [GROUP_SUM_W-1:0] partial;

    for (genvar s = 0; s < GROUP; s++) begin : g_magnitude
      logic signed [FE_W:0] extended;

      assign extended = (FE_W + 1)'($signed(fe_data[g*GROUP+s]));
      assign magnitude[s] = MAG_W'(extended < 0 ? -extended : extended);
    end

    always_comb begin
      partial = '0;
      for (int s = 0; s < GROUP; s++) begin
        partial = partial + GROUP_SUM_W'(magnitude[s]);
      end
    end

    always_ff @(posedge clk) begin
      group_sum[g] <= partial;
    end
  end

  // AGC beat sum
  logic [SUM_W-1:0] beat_sum;
  logic sum_valid;
  logic [SUM_W-1:0] beat_sum_next;

  always_comb begin
    beat_sum_next = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      beat_sum_next = beat_sum_next + SUM_W'(group_sum[g]);
    end
  end

  always_ff @(posedge clk) begin
    beat_sum <= beat_sum_next;
  end

  // AGC error and loop scaling
  logic [TARGET_W-1:0] target_sum;
  logic signed [ERR_SUM_W-1:0] err_sum;
  logic signed [ERR_SUM_W-1:0] err_sum_next;
  logic signed [DELTA_W-1:0] delta;
  logic err_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_sum <= '0;
    end else begin
      target_sum <= target_setting * TARGET_W'(P);
    end
  end

  assign err_sum_next = $signed(ERR_SUM_W'(target_sum)) - $signed(ERR_SUM_W'(beat_sum));

  always_ff @(posedge clk) begin
    err_sum <= err_sum_next;
    delta   <= (DELTA_W'(err_sum_next) <<< LOOP_SCALE) >>> shift_setting;
  end

  // AGC pipeline valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      sum_valid   <= 1'b0;
      err_valid   <= 1'b0;
    end else if (soft_reset) begin
      group_valid <= 1'b0;
      sum_valid   <= 1'b0;
      err_valid   <= 1'b0;
    end else begin
      group_valid <= fe_valid;
      sum_valid   <= group_valid;
      err_valid   <= sum_valid;
    end
  end

  // Gain accumulator
  logic [ACC_W-1:0] acc;
  logic signed [ACC_SUM_W-1:0] acc_next;

  assign acc_next = $signed(ACC_SUM_W'(acc)) + ACC_SUM_W'(delta);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= ACC_ONE;
    end else if (soft_reset) begin
      acc <= ACC_ONE;
    end else if (err_valid && agc_run) begin
      if (acc_next < 0) begin
        acc <= '0;
      end else if (acc_next > $signed(ACC_SUM_W'(ACC_MAX))) begin
        acc <= ACC_MAX;
      end else begin
        acc <= acc_next[ACC_W-1:0];
      end
    end
  end

  assign agc_gain = acc[ACC_FRAC+:GAIN_W];

  // Settle detector
  logic signed [BLOCK_W-1:0] block_err;
  logic signed [BLOCK_W-1:0] block_err_next;
  logic [BLOCK_W-1:0] block_mag;
  logic [BEAT_CNT_W-1:0] beat_count;
  logic [BLOCK_CNT_W-1:0] good_blocks;
  logic block_end;

  assign block_err_next = block_err + BLOCK_W'(err_sum);
  assign block_mag = block_err_next[BLOCK_W-1] ? BLOCK_W'(-block_err_next) : block_err_next;
  assign block_end = err_valid && (beat_count == BEAT_CNT_W'(SETTLE_BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_err   <= '0;
      beat_count  <= '0;
      good_blocks <= '0;
      agc_settled <= 1'b0;
    end else if (soft_reset) begin
      block_err   <= '0;
      beat_count  <= '0;
      good_blocks <= '0;
      agc_settled <= 1'b0;
    end else if (block_end) begin
      block_err  <= '0;
      beat_count <= '0;
      if (block_mag <= BLOCK_TOL) begin
        if (good_blocks == BLOCK_CNT_W'(SETTLE_BLOCKS - 1)) begin
          agc_settled <= 1'b1;
        end
        if (good_blocks != BLOCK_CNT_W'(SETTLE_BLOCKS)) begin
          good_blocks <= good_blocks + 1'b1;
        end
      end else begin
        good_blocks <= '0;
        if (block_mag > BLOCK_DROP) begin
          agc_settled <= 1'b0;
        end
      end
    end else if (err_valid) begin
      block_err  <= block_err_next;
      beat_count <= beat_count + 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (P % GROUP == 0)
    else $error("P must be a multiple of %0d", GROUP);
    assert (P_LOG2 <= 10)
    else $error("P too large for the AGC loop scaling");
  end

  property p_valid_follows_input;
    @(posedge clk) disable iff (!rst_n) fe_valid |-> $past(
        adc_valid
    ) && !$past(
        soft_reset
    );
  endproperty
  a_valid_follows_input :
  assert property (p_valid_follows_input);

  property p_held_in_soft_reset;
    @(posedge clk) disable iff (!rst_n) soft_reset |=> !fe_valid && agc_gain == GAIN_ONE && !agc_settled;
  endproperty
  a_held_in_soft_reset :
  assert property (p_held_in_soft_reset);

  property p_gain_holds_when_stopped;
    @(posedge clk) disable iff (!rst_n) !agc_run && !soft_reset |=> $stable(
        agc_gain
    );
  endproperty
  a_gain_holds_when_stopped :
  assert property (p_gain_holds_when_stopped);

  property p_settle_needs_blocks;
    @(posedge clk) disable iff (!rst_n) agc_settled && !$past(
        agc_settled
    ) |-> $past(
        block_end
    );
  endproperty
  a_settle_needs_blocks :
  assert property (p_settle_needs_blocks);
`endif

endmodule
