// Front-end testbench: offset, gain and saturation per sample, the AGC loop
// cycle by cycle, and AGC convergence on a 1+0.6D PAM4 signal
module tb_frontend #(
    parameter int unsigned P = 160,
    parameter int unsigned NUM_TAPS = 12
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(8, P, NUM_TAPS);
  localparam int unsigned HISTORY = 8;
  localparam int unsigned WATCHDOG = 40000;

  logic clk;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  logic adc_valid = 1'b0;
  logic [P-1:0][ADC_W-1:0] adc_data = '0;
  logic signed [OFFSET_W-1:0] fe_offset = '0;
  logic [TRIM_W-1:0] fe_gain_trim = 8'd128;
  logic agc_run = 1'b0;
  logic [7:0] agc_target = 8'd35;
  logic [3:0] agc_shift = 4'd4;
  logic fe_valid;
  logic [P-1:0][FE_W-1:0] fe_data;
  logic [GAIN_W-1:0] agc_gain;
  logic agc_settled;

`ifdef AJR_GATE_LEVEL
  // The synthesized netlist is built for the default configuration and takes no parameters
  ajr_frontend dut (
`else
  ajr_frontend #(
      .CFG(CFG)
  ) dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .fe_offset(fe_offset),
      .fe_gain_trim(fe_gain_trim),
      .agc_run(agc_run),
      .agc_target(agc_target),
      .agc_shift(agc_shift),
      .fe_valid(fe_valid),
      .fe_data(fe_data),
      .agc_gain(agc_gain),
      .agc_settled(agc_settled)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % int'(high - low + 1));
  endfunction

  function automatic int saturate(int value, int low, int high);
    return value > high ? high : (value < low ? low : value);
  endfunction

  function automatic int log2_ceil(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Inputs and outputs of every cycle, newest first, as the reference model reads them
  typedef struct {
    bit adc_valid;
    int adc[P];
    int offset;
    int trim;
    bit run;
    int target;
    int shift;
    bit soft_reset;
    bit fe_valid;
    int fe_sum;
    int gain;
  } cycle_t;

  cycle_t past[HISTORY];
  longint unsigned cycle;
  int unsigned errors = 0;
  int unsigned checked_beats = 0;
  int unsigned saturated_high = 0;
  int unsigned saturated_low = 0;

  // Reference state
  int model_acc;
  int model_block_err;
  int model_block_beats;
  int model_good_blocks;
  bit model_settled;

  task automatic model_reset();
    model_acc = 128 * 256;
    model_block_err = 0;
    model_block_beats = 0;
    model_good_blocks = 0;
    model_settled = 1'b0;
  endtask

  // Expected outputs of the cycle that ends at this edge, from the cycles before it.
  // past[0] is the cycle ending now, past[1] the one before, and so on.
  task automatic model_cycle();
    int factor;
    int mean_error;
    // Data path: the settings are registered on entry, the gain factor is formed from the
    // trim setting and the AGC gain, and the scale and bias registers follow it
    factor = saturate((past[4].trim * past[3].gain + 64) >>> 7, 0, 1023);
    if (past[0].fe_valid != (past[1].adc_valid && !past[1].soft_reset)) begin
      $display("ERROR cycle %0d: fe_valid %0b", cycle, past[0].fe_valid);
      errors++;
    end
    if (past[0].fe_valid) begin
      for (int k = 0; k < P; k++) begin
        int expected = saturate(((past[1].adc[k] - past[3].offset) * factor + 64) >>> 7, -128, 127);
        if (int'($signed(fe_data[k])) != expected) begin
          if (errors < 20) begin
            $display(
                "ERROR cycle %0d: sample %0d is %0d, expected %0d (adc %0d offset %0d factor %0d)",
                cycle, k, $signed(fe_data[k]), expected, past[1].adc[k], past[3].offset, factor);
          end
          errors++;
        end
        if (expected == 127) saturated_high++;
        if (expected == -128) saturated_low++;
      end
      checked_beats++;
    end

    // AGC: the beat at the output in cycle t moves the gain at the end of cycle t + 3, with the
    // target and shift settings registered on entry
    if (past[0].soft_reset) begin
      model_reset();
    end else if (past[3].fe_valid && !past[3].soft_reset && !past[2].soft_reset &&
                 !past[1].soft_reset) begin
      int error_sum = past[3].target * int'(P) - past[3].fe_sum;
      int delta = (error_sum <<< (10 - log2_ceil(P))) >>> past[2].shift;
      if (past[0].run) model_acc = saturate(model_acc + delta, 0, (1 << 18) - 1);
      // Settle detector over blocks of eight beats
      model_block_err += error_sum;
      model_block_beats++;
      if (model_block_beats == 8) begin
        mean_error = model_block_err < 0 ? -model_block_err : model_block_err;
        if (mean_error <= 4 * 8 * int'(P)) begin
          model_good_blocks = model_good_blocks < 8 ? model_good_blocks + 1 : 8;
          if (model_good_blocks == 8) model_settled = 1'b1;
        end else begin
          model_good_blocks = 0;
          if (mean_error > 8 * 8 * int'(P)) model_settled = 1'b0;
        end
        model_block_err   = 0;
        model_block_beats = 0;
      end
    end
  endtask

  task automatic check_agc();
    if (int'(agc_gain) != (model_acc >>> 8)) begin
      if (errors < 20)
        $display("ERROR cycle %0d: gain %0d, expected %0d", cycle, agc_gain, model_acc >>> 8);
      errors++;
    end
    if (agc_settled != model_settled) begin
      if (errors < 20)
        $display("ERROR cycle %0d: settled %0b, expected %0b", cycle, agc_settled, model_settled);
      errors++;
    end
  endtask

  // Sample the cycle that ends at this edge, before the design updates
  task automatic reset_past();
    for (int h = 0; h < HISTORY; h++) begin
      past[h].adc_valid = 1'b0;
      past[h].soft_reset = 1'b0;
      past[h].fe_valid = 1'b0;
      past[h].offset = 0;
      past[h].trim = 128;
      past[h].gain = 128;
      past[h].target = 0;
      past[h].shift = 0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      reset_past();
    end else begin
      for (int h = HISTORY - 1; h > 0; h--) past[h] = past[h-1];
      past[0].adc_valid = adc_valid;
      for (int k = 0; k < P; k++) past[0].adc[k] = int'($signed(adc_data[k]));
      past[0].offset = int'(fe_offset);
      past[0].trim = int'(fe_gain_trim);
      past[0].run = agc_run;
      past[0].target = int'(agc_target);
      past[0].shift = int'(agc_shift);
      past[0].soft_reset = soft_reset;
      past[0].fe_valid = fe_valid;
      past[0].gain = int'(agc_gain);
      past[0].fe_sum = 0;
      for (int k = 0; k < P; k++) begin
        past[0].fe_sum += fe_data[k][FE_W-1] ? -int'($signed(fe_data[k])) : int'(fe_data[k]);
      end
      model_cycle();
      cycle++;
    end
  end

  // Model state after the edge is compared with the design's registered outputs
  always @(negedge clk) begin
    if (rst_n && cycle > 0) check_agc();
  end

  // 1+0.6D PAM4 source
  int previous_symbol = 0;
  int amplitude = 10;
  int dc = 0;
  int noise = 0;
  int unsigned pattern = 0;
  int level = 0;

  task automatic drive_beat(bit valid);
    adc_valid = valid;
    for (int k = 0; k < P; k++) begin
      int symbol;
      int value;
      case (pattern)
        0: begin
          symbol = rand_range(0, 3) * 2 - 3;
          value  = int'(amplitude * (symbol + 0.6 * previous_symbol));
          value += dc + rand_range(-noise, noise);
          previous_symbol = symbol;
        end
        1: value = rand_range(-64, 63);
        default: value = (k % 2 == 0) ? level : -level;
      endcase
      adc_data[k] = ADC_W'(saturate(value, -64, 63));
    end
  endtask

  task automatic run_beats(int count, int valid_percent);
    repeat (count) begin
      #1 drive_beat(rand_range(1, 100) <= valid_percent);
      @(posedge clk);
    end
  endtask

  // Mean absolute output over a number of valid beats
  task automatic measure(int count, output real mean, output real outer);
    real total = 0;
    real outer_total = 0;
    int  outer_count = 0;
    int  beats = 0;
    while (beats < count) begin
      #1 drive_beat(1'b1);
      @(posedge clk);
      if (fe_valid) begin
        for (int k = 0; k < P; k++) begin
          int value = int'($signed(fe_data[k]));
          total += value < 0 ? -value : value;
          if (value > 52) begin
            outer_total += value;
            outer_count++;
          end
        end
        beats++;
      end
    end
    mean  = total / (count * P);
    outer = (outer_count > 0) ? outer_total / outer_count : 0;
  endtask

  task automatic convergence(int scale, int offset, int trim, int beats_allowed);
    real mean;
    real outer;
    int  settled_at = -1;
    // Settings change after the edge, never in its time step
    #1;
    pattern = 0;
    amplitude = scale;
    dc = offset;
    fe_offset = OFFSET_W'(offset);
    fe_gain_trim = TRIM_W'(trim);
    noise = 1;
    agc_target = 8'd35;
    agc_shift = 4'd4;
    soft_reset = 1'b1;
    @(posedge clk);
    #1 soft_reset = 1'b0;
    agc_run = 1'b1;
    for (int beat = 0; beat < beats_allowed; beat++) begin
      #1 drive_beat(1'b1);
      @(posedge clk);
      if (agc_settled && settled_at < 0) settled_at = beat;
    end
    measure(200, mean, outer);
    $display(
        "amplitude %0d offset %0d trim %0d: settled after %0d beats, gain %0d, mean %0.2f, outer level %0.2f",
        scale, offset, trim, settled_at, agc_gain, mean, outer);
    if (settled_at < 0) begin
      $display("ERROR: AGC did not settle within %0d beats", beats_allowed);
      errors++;
    end
    if (mean < 33.5 || mean > 36.5) begin
      $display("ERROR: mean absolute output %0.2f, target 35", mean);
      errors++;
    end
    // Above 52 only the levels 48 + 0.6 * 48 = 76.8 and 48 + 0.6 * 16 = 57.6 remain, which
    // average 67.2 at the default level scale
    if (outer < 64.0 || outer > 70.5) begin
      $display("ERROR: outer levels average %0.2f", outer);
      errors++;
    end
  endtask

  initial begin
    int seed;
    cycle = 0;
    model_reset();
    reset_past();
    if ($value$plusargs("seed=%d", seed)) rng_state = 32'h9E37_79B9 ^ seed;
    void'(rand32());
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Control outputs are known once reset ends, from any start state
    @(negedge clk);
    if ($isunknown({fe_valid, agc_gain, agc_settled})) begin
      $display("ERROR: control outputs unknown after reset (valid %b gain %b settled %b)", fe_valid,
               agc_gain, agc_settled);
      errors++;
    end

    // Convergence from several input levels, offsets and trims
    convergence(10, 0, 128, 1500);
    convergence(6, 3, 128, 1500);
    convergence(13, -4, 128, 1500);
    convergence(8, 0, 96, 1500);

    // Settle detector at its limits, with the loop stopped and the gain at 1.0: a mean
    // 4 below the target is still good, 8 below keeps settled, 9 below drops it
    #1;
    pattern = 2;
    agc_run = 1'b0;
    fe_offset = '0;
    fe_gain_trim = 8'd128;
    agc_target = 8'd35;
    // Hold the soft reset until the settings and the gain of 1.0 reach the input stage
    soft_reset = 1'b1;
    repeat (4) @(posedge clk);
    #1 soft_reset = 1'b0;
    level = 31;
    run_beats(70, 100);
    if (!agc_settled) begin
      $display("ERROR: not settled with the mean exactly at the tolerance");
      errors++;
    end
    level = 27;
    run_beats(20, 100);
    if (!agc_settled) begin
      $display("ERROR: settled dropped with the mean exactly at the drop limit");
      errors++;
    end
    level = 26;
    run_beats(20, 100);
    if (agc_settled) begin
      $display("ERROR: settled held beyond the drop limit");
      errors++;
    end

    // Random traffic: random samples, offsets, trims, targets, shifts and gaps
    pattern = 1;
    for (int block = 0; block < 60; block++) begin
      #1;
      fe_offset = OFFSET_W'(rand_range(-128, 127));
      fe_gain_trim = TRIM_W'(rand_range(0, 255));
      agc_target = 8'(rand_range(0, 255));
      agc_shift = 4'(rand_range(0, 15));
      agc_run = rand_range(0, 3) != 0;
      if (block % 7 == 3) soft_reset = 1'b1;
      @(posedge clk);
      #1 soft_reset = 1'b0;
      run_beats(rand_range(5, 60), 85);
      if (block == 31) begin
        // Asynchronous reset in mid-traffic
        #3 rst_n = 1'b0;
        @(posedge clk);
        @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end

    // The same PAM4 traffic with single-cycle settings changes
    pattern   = 0;
    amplitude = 12;
    for (int beat = 0; beat < 400; beat++) begin
      #1;
      agc_run = rand_range(0, 9) != 0;
      if (rand_range(0, 49) == 0) agc_shift = 4'(rand_range(2, 8));
      if (rand_range(0, 49) == 0) agc_target = 8'(rand_range(20, 50));
      soft_reset = rand_range(0, 199) == 0;
      drive_beat(rand_range(0, 9) != 0);
      @(posedge clk);
    end
    #1 soft_reset = 1'b0;
    adc_valid = 1'b0;
    repeat (10) @(posedge clk);

    if (checked_beats < 5000) begin
      $display("ERROR: only %0d beats checked", checked_beats);
      errors++;
    end
    if (saturated_high == 0 || saturated_low == 0) begin
      $display("ERROR: saturation not reached (%0d high, %0d low)", saturated_high, saturated_low);
      errors++;
    end
    $display("P=%0d: %0d beats checked, %0d/%0d saturated samples", P, checked_beats,
             saturated_high, saturated_low);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1);
  end

endmodule
