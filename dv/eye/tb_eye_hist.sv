// Eye histogram testbench: bin counts, window length, busy and done against a reference count
module tb_eye_hist #(
    parameter int unsigned P = 160,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned RUNS = 40
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(NUM_LANES, P, 12);
  localparam int unsigned NUM_PHYS = ajr_num_phys(CFG);
  localparam int unsigned K = CFG.K;
  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [PHYS_W-1:0] lane = '0;
  logic [15:0] window = '0;
  logic [NUM_PHYS-1:0] pd_valid = '0;
  ajr_pd_pos_t [NUM_PHYS-1:0][K-1:0] pd = '0;
  logic [EYE_BINS-1:0][EYE_CNT_W-1:0] eye_bins;
  logic busy;
  logic done;

  ajr_eye_hist #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .lane(lane),
      .window(window),
      .pd_valid(pd_valid),
      .pd(pd),
      .eye_bins(eye_bins),
      .busy(busy),
      .done(done)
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

  // Reference: bin i counts values v with floor(v / 4) == i - 32
  int ref_bins[EYE_BINS];
  int ref_remaining;
  int ref_lane;
  bit ref_running;
  longint unsigned cycle;
  longint unsigned done_due;
  int unsigned errors = 0;
  int unsigned completed = 0;
  int unsigned counted_values = 0;
  int unsigned saturated_bins = 0;

  task automatic reference_start();
    for (int i = 0; i < EYE_BINS; i++) ref_bins[i] = 0;
    ref_remaining = int'(window);
    ref_lane = int'(lane);
    ref_running = 1'b1;
    done_due = cycle + ((window == 0) ? 1 : longint'(window) + 3);
  endtask

  task automatic reference_beat();
    if (ref_remaining > 0) begin
      ref_remaining--;
      if (ref_lane < int'(NUM_PHYS) && pd_valid[ref_lane]) begin
        for (int i = 0; i < int'(K); i++) begin
          int value = int'($signed(pd[ref_lane][i].value));
          int index = (value >= 0 ? value / 4 : -((-value + 3) / 4)) + 32;
          if (ref_bins[index] < 65535) ref_bins[index]++;
          counted_values++;
        end
      end
    end
  endtask

  task automatic compare_bins(string when);
    for (int i = 0; i < EYE_BINS; i++) begin
      if (int'(eye_bins[i]) != ref_bins[i]) begin
        if (errors < 20) begin
          $display("ERROR cycle %0d (%s): bin %0d is %0d, expected %0d", cycle, when, i,
                   eye_bins[i], ref_bins[i]);
        end
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_running   = 1'b0;
      ref_remaining = 0;
      for (int i = 0; i < EYE_BINS; i++) ref_bins[i] = 0;
    end else begin
      cycle++;
      if (start) begin
        reference_start();
      end else begin
        reference_beat();
      end
    end
  end

  // Flags and final counts, after the design has updated
  always @(negedge clk) begin
    if (rst_n && cycle > 0) begin
      if (ref_running && cycle == done_due) begin
        if (!done || busy) begin
          $display("ERROR cycle %0d: done %0b busy %0b at the end of the window", cycle, done,
                   busy);
          errors++;
        end
        compare_bins("done");
        for (int i = 0; i < EYE_BINS; i++) if (ref_bins[i] == 65535) saturated_bins++;
        ref_running = 1'b0;
        completed++;
      end else if (ref_running && (done || !busy)) begin
        $display("ERROR cycle %0d: done %0b busy %0b during the window", cycle, done, busy);
        errors++;
      end
    end
  end

  task automatic drive_pd(int spread_mode);
    logic [95:0] noise;
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      pd_valid[p] = rand_range(0, 9) != 0;
      for (int i = 0; i < int'(K); i++) begin
        noise = {rand32(), rand32(), rand32()};
        pd[p][i] = noise[$bits(ajr_pd_pos_t)-1:0];
        case (spread_mode)
          0: pd[p][i].value = EQ_W'(rand_range(-128, 127));
          1: pd[p][i].value = EQ_W'(rand_range(0, 3) * 32 - 48 + rand_range(-5, 5));
          default: pd[p][i].value = EQ_W'(rand_range(17, 18));
        endcase
      end
    end
  endtask

  task automatic scan(int lane_number, int beats, int spread_mode, int extra);
    #1;
    lane   = PHYS_W'(lane_number);
    window = 16'(beats);
    start  = 1'b1;
    drive_pd(spread_mode);
    @(posedge clk);
    #1 start = 1'b0;
    lane   = PHYS_W'(rand32());
    window = 16'(rand32());
    repeat (beats + extra) begin
      drive_pd(spread_mode);
      @(posedge clk);
      #1;
    end
  endtask

  initial begin
    int seed;
    cycle = 0;
    ref_running = 1'b0;
    if ($value$plusargs("seed=%d", seed)) rng_state = 32'h9E37_79B9 ^ seed;
    void'(rand32());
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Directed: empty window, one beat, out-of-range lane, every lane in turn
    scan(0, 0, 0, 4);
    scan(1, 1, 0, 6);
    scan(15, 20, 0, 6);
    for (int p = 0; p < int'(NUM_PHYS); p++) scan(p, 30, 1, 5);

    // Counter saturation: every value in one bin
    scan(0, 90000 / int'(K), 2, 6);

    // Random windows, some restarted before they end
    for (int run = 0; run < int'(RUNS); run++) begin
      automatic int beats = rand_range(0, 300);
      automatic int lane_number = rand_range(0, int'(NUM_PHYS));
      if (run % 5 == 4) begin
        scan(lane_number, beats, run % 2, -beats / 2);
      end else begin
        scan(lane_number, beats, run % 2, rand_range(4, 20));
      end
      if (run == RUNS / 2) begin
        // Asynchronous reset in mid-window
        scan(lane_number, 200, 0, -100);
        #3 rst_n = 1'b0;
        @(posedge clk);
        #1;
        if (busy || done || eye_bins != '0) begin
          $display("ERROR: reset left busy %0b done %0b or counts", busy, done);
          errors++;
        end
        @(posedge clk);
        #3 rst_n = 1'b1;
        // A start in the first cycle after reset
        scan(lane_number, 40, 0, 5);
      end
    end

    // Counts stay put once done
    scan(2, 25, 0, 5);
    compare_bins("idle");
    repeat (20) begin
      drive_pd(0);
      @(posedge clk);
    end
    #1 compare_bins("idle later");

    if (completed < RUNS / 2 || counted_values < 1000 || saturated_bins == 0) begin
      $display("ERROR: %0d scans completed, %0d values counted, %0d saturated bins", completed,
               counted_values, saturated_bins);
      errors++;
    end
    $display("K=%0d lanes=%0d: %0d scans, %0d values, %0d saturated bins", K, NUM_PHYS, completed,
             counted_values, saturated_bins);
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
