// FFE testbench: random taps, data and bank swaps against a reference convolution
module tb_ffe #(
    parameter int unsigned P = 160,
    parameter int unsigned NUM_TAPS = 12,
    parameter int unsigned BEATS = 3000
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(8, P, NUM_TAPS);
  localparam int unsigned NUM_PRE = CFG.NUM_PRE;
  localparam int unsigned WATCHDOG = 4 * BEATS + 1000;

  logic clk;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  logic in_valid = 1'b0;
  logic [P-1:0][FE_W-1:0] in_data = '0;
  logic active_sel = 1'b0;
  ajr_bank_t [1:0] banks = '0;
  logic out_valid;
  logic [P-1:0][EQ_W-1:0] out_data;
  logic out_tag;

  ajr_ffe #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .in_valid(in_valid),
      .in_data(in_data),
      .active_sel(active_sel),
      .banks(banks),
      .out_valid(out_valid),
      .out_data(out_data),
      .out_tag(out_tag)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Stimulus random source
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

  // Reference model: the symbol stream since the last reset and the expected beats
  typedef struct {
    longint unsigned cycle;
    logic tag;
    int values[P];
  } beat_t;

  int stream[$];
  beat_t expected[$];
  longint unsigned cycle;
  int unsigned errors = 0;
  int unsigned checked_beats = 0;
  int unsigned tag_changes = 0;
  int unsigned saturated = 0;
  logic last_checked_tag = 1'b0;

  function automatic int saturate(int value, int width);
    int high = (1 << (width - 1)) - 1;
    int low = -(1 << (width - 1));
    return value > high ? high : (value < low ? low : value);
  endfunction

  function automatic int floor_shift(int value, int shift);
    return value >>> shift;
  endfunction

  // Equalized symbol n of the stream, with zeros before the first sample
  function automatic int equalize(int n, logic [MAX_TAPS-1:0][TAP_W-1:0] taps);
    int acc = 0;
    for (int j = 0; j < NUM_TAPS; j++) begin
      int index = n + NUM_PRE - j;
      int tap = (j == NUM_PRE) ? 64 : int'($signed(taps[j]));
      int sample = (index >= 0 && index < stream.size()) ? stream[index] : 0;
      acc += tap * sample;
    end
    return saturate(floor_shift(acc + 32, 6), EQ_W);
  endfunction

  // Called on the clock edge that takes a valid beat
  task automatic reference_beat();
    beat_t beat;
    int base;
    base = stream.size();
    for (int k = 0; k < P; k++) begin
      stream.push_back(int'($signed(in_data[k])));
    end
    beat.cycle = cycle + 2;
    beat.tag   = active_sel;
    for (int k = 0; k < P; k++) begin
      beat.values[k] = equalize(base + k - int'(NUM_PRE), banks[active_sel].taps);
    end
    expected.push_back(beat);
  endtask

  task automatic reference_reset();
    stream.delete();
    expected.delete();
  endtask

  // Check the outputs of the cycle that just ended
  task automatic check_outputs();
    if (expected.size() != 0 && expected[0].cycle == cycle) begin
      beat_t beat;
      beat = expected.pop_front();
      if (!out_valid) begin
        $display("ERROR cycle %0d: missing output beat", cycle);
        errors++;
      end else begin
        if (out_tag !== beat.tag) begin
          $display("ERROR cycle %0d: tag %0b, expected %0b", cycle, out_tag, beat.tag);
          errors++;
        end
        for (int k = 0; k < P; k++) begin
          if (int'($signed(out_data[k])) != beat.values[k]) begin
            if (errors < 20) begin
              $display("ERROR cycle %0d: output %0d is %0d, expected %0d", cycle, k,
                       $signed(out_data[k]), beat.values[k]);
            end
            errors++;
          end
          if (beat.values[k] == 127 || beat.values[k] == -128) saturated++;
        end
        if (checked_beats != 0 && out_tag != last_checked_tag) tag_changes++;
        last_checked_tag = out_tag;
        checked_beats++;
      end
    end else if (out_valid) begin
      $display("ERROR cycle %0d: unexpected output beat", cycle);
      errors++;
    end
  endtask

  // Stimulus helpers
  function automatic ajr_bank_t random_bank(int spread);
    ajr_bank_t bank;
    bank = '0;
    for (int j = 0; j < MAX_TAPS; j++) begin
      bank.taps[j] = TAP_W'(rand_range(-spread, spread));
    end
    bank.taps[NUM_PRE] = TAP_W'(rand_range(-128, 127));
    if (rand32() % 8 == 0) bank.taps[rand32()%NUM_TAPS] = (rand32() % 2 == 0) ? 8'h80 : 8'h7f;
    return bank;
  endfunction

  function automatic int random_sample(int mode);
    case (mode)
      0: return rand_range(-128, 127);
      1: return (rand_range(0, 3) * 2 - 3) * 16 + rand_range(-6, 6);
      default: return rand_range(-40, 40);
    endcase
  endfunction

  int mode;
  int swap_gap;
  int phase;

  initial begin
    int seed;
    cycle = 0;
    if ($value$plusargs("seed=%d", seed)) rng_state = 32'h9E37_79B9 ^ seed;
    void'(rand32());

    banks[0] = random_bank(127);
    banks[1] = random_bank(127);
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    swap_gap = 3;
    for (int beat = 0; beat < BEATS; beat++) begin
      phase = beat * 4 / BEATS;
      mode  = (beat / 97) % 3;

      // Drive the next cycle's inputs just after the edge
      #1;
      in_valid = (rand32() % 10) != 0;
      for (int k = 0; k < P; k++) in_data[k] = FE_W'(random_sample(mode));

      if (phase == 0 || phase == 2) begin
        // Static banks, tag toggled at random, so single beats differ from both neighbours
        active_sel = (rand32() & 1) != 0;
      end else if (--swap_gap <= 0) begin
        // Swap as the sequencer does: load the inactive bank and make it active at once
        banks[!active_sel] = random_bank((rand32() % 2 == 0) ? 127 : 20);
        active_sel = !active_sel;
        swap_gap = rand_range(2, 6);
      end

      soft_reset = (rand32() % 211) == 0;
      if (beat == BEATS / 2 + 7) begin
        // Asynchronous reset in mid-traffic, held over two edges
        #2 rst_n = 1'b0;
        reference_reset();
        @(posedge clk);
        @(posedge clk);
        #3 rst_n = 1'b1;
      end
      @(posedge clk);
    end
    #1 in_valid = 1'b0;
    soft_reset = 1'b0;
    repeat (4) @(posedge clk);
    #1;

    if (checked_beats < BEATS / 2) begin
      $display("ERROR: only %0d beats checked", checked_beats);
      errors++;
    end
    if (tag_changes < BEATS / 10) begin
      $display("ERROR: only %0d tag changes seen", tag_changes);
      errors++;
    end
    $display("P=%0d taps=%0d: %0d beats checked, %0d tag changes, %0d saturated outputs", P,
             NUM_TAPS, checked_beats, tag_changes, saturated);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

  // Reference bookkeeping on every rising edge, sampled before the stimulus moves
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      check_outputs();
      if (soft_reset) begin
        reference_reset();
      end else if (in_valid) begin
        reference_beat();
      end
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1);
  end

endmodule
