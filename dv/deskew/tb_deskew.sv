// Deskew unit test: group forming, join delays across the whole window
// (both ends, odd and even), skew errors, marker checks with damaged markers,
// lane reset, group take-down, re-forming, and forming from a lane that only
// the group mask names, with every aligned read checked against the beat
// written at the read time minus the lane's delay. With +spare_at_limit it
// runs the take-down cases of a group whose last aligned lane is lost while
// a spare is pending instead.
module tb_deskew #(
    parameter int unsigned P_SYMBOLS = 32,
    parameter int unsigned PERIOD = 512
);

  import ajr_pkg::*;

  function automatic ajr_cfg_t make_cfg();
    ajr_cfg_t cfg;
    cfg = ajr_cfg_small(3, P_SYMBOLS, 8);
    cfg.MARKER_PERIOD = PERIOD;
    return cfg;
  endfunction

  localparam ajr_cfg_t CFG = make_cfg();
  localparam int SPAN = int'(PERIOD);
  localparam int unsigned P = P_SYMBOLS;
  localparam int unsigned NUM_PHYS = 4;
  localparam int unsigned BEAT_W = P * SYM_W;
  localparam int unsigned DELAY_W = $clog2(CFG.DESKEW_DEPTH);
  localparam int unsigned FORM_DELAY = CFG.SKEW_BEATS + CFG.SKEW_MARGIN + CFG.DMIN;
  localparam int unsigned READ_LATENCY = 2;
  localparam int CYCLES = 66 * SPAN;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bond_en = 1'b0;

  always #1 clk = ~clk;

  logic [NUM_PHYS-1:0] wr_valid = '0;
  logic [NUM_PHYS-1:0][P-1:0][SYM_W-1:0] wr_data;
  logic [NUM_PHYS-1:0] wr_marker = '0;
  logic [NUM_PHYS-1:0] wr_marker_good = '0;
  logic [NUM_PHYS-1:0][SEQ_W-1:0] wr_seq = '0;
  logic [NUM_PHYS-1:0] wr_good = '0;
  logic [NUM_PHYS-1:0] lane_reset = '0;
  logic [NUM_PHYS-1:0] group_lanes = 4'b0111;

  logic [NUM_PHYS-1:0][P-1:0][SYM_W-1:0] rd_data;
  logic [NUM_PHYS-1:0] rd_marker;
  logic [NUM_PHYS-1:0][SEQ_W-1:0] rd_seq;
  logic [NUM_PHYS-1:0] rd_good;
  logic [NUM_PHYS-1:0] aligned;
  logic [NUM_PHYS-1:0] skew_error;
  logic [NUM_PHYS-1:0][DELAY_W-1:0] delay;
  logic group_up;
  logic marker_beat;
  logic [MARKER_PHASE_W-1:0] read_phase;
  logic [SEQ_W-1:0] expected_seq;
  logic [NUM_PHYS-1:0] align_drop;
  logic [NUM_PHYS-1:0] skew_event;
  logic group_down;

  ajr_deskew #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .bond_en     (bond_en),
      .wr_valid    (wr_valid),
      .wr_data     (wr_data),
      .wr_marker   (wr_marker),
      .wr_marker_good(wr_marker_good),
      .wr_seq      (wr_seq),
      .wr_good     (wr_good),
      .lane_reset  (lane_reset),
      .group_lanes (group_lanes),
      .rd_data     (rd_data),
      .rd_marker   (rd_marker),
      .rd_seq      (rd_seq),
      .rd_good     (rd_good),
      .aligned     (aligned),
      .skew_error  (skew_error),
      .delay       (delay),
      .group_up    (group_up),
      .marker_beat (marker_beat),
      .read_phase  (read_phase),
      .expected_seq(expected_seq),
      .align_drop  (align_drop),
      .skew_event  (skew_event),
      .group_down  (group_down)
  );

  // Beat contents name their lane and write time
  function automatic logic [BEAT_W-1:0] pattern(int lane, int t);
    logic [BEAT_W-1:0] b;
    int unsigned x;
    x = (t * 2654435761) ^ (lane * 40503) ^ 32'h5bd1e995;
    for (int i = 0; i < BEAT_W; i += 32) begin
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      for (int j = 0; j < 32 && i + j < BEAT_W; j++) b[i+j] = x[j];
    end
    return b;
  endfunction

  // Each lane writes a marker at its own phase of the period
  int marker_phase[NUM_PHYS];
  bit markers_on[NUM_PHYS];
  int cycle = 0;
  int errors = 0;
  int phase_ref = -1;
  int last_phase = 0;
  int last_seq = 0;
  int reads_checked = 0;
  int groups_formed = 0;
  int downs = 0;
  int drops = 0;
  int skews = 0;
  int stable_since[NUM_PHYS];
  int lane_drops[NUM_PHYS];
  bit written_marker[NUM_PHYS][int];
  int dark_from[NUM_PHYS];
  int seq_offset[NUM_PHYS];
  int founder = 0;

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("cycle %0d: %s", cycle, what);
  endfunction

  // The common write count runs one ahead of the loop counter
  function automatic int count();
    return cycle + 1;
  endfunction

  function automatic int modp(int x);
    return ((x % SPAN) + SPAN) % SPAN;
  endfunction

  function automatic int join_delay(int p);
    return modp(phase_ref - marker_phase[p]);
  endfunction

  function automatic bit in_window(int d);
    return d >= CFG.DMIN && d <= CFG.DESKEW_DEPTH - 1;
  endfunction

  // Read side and group checks, for the outputs of this cycle
  function automatic void check();
    int t;
    int d;
    if (group_down) downs++;
    drops += $countones(align_drop);
    for (int p = 0; p < NUM_PHYS; p++) lane_drops[p] += int'(align_drop[p]);
    skews += $countones(skew_event);
    // While the group is down the status keeps the last group's phase and count
    if (!group_up) begin
      if (aligned != '0) fail("lane aligned without a group");
      if (int'(read_phase) != last_phase || int'(expected_seq) != last_seq)
        fail($sformatf("group status %0d and %0d while down, expected %0d and %0d", read_phase,
                       expected_seq, last_phase, last_seq));
      phase_ref = -1;
      return;
    end
    last_phase = int'(read_phase);
    last_seq   = int'(expected_seq);
    if (phase_ref < 0) return;
    if (int'(read_phase) != phase_ref)
      fail($sformatf("read phase %0d, expected %0d", read_phase, phase_ref));
    if (marker_beat != (modp(count() - phase_ref) == READ_LATENCY))
      fail("marker beat off the read phase");
    for (int p = 0; p < NUM_PHYS; p++) begin
      if (!markers_on[p] || cycle >= dark_from[p] || cycle - stable_since[p] < 3 * SPAN) continue;
      d = join_delay(p);
      if (in_window(d)) begin
        if (!aligned[p]) fail($sformatf("lane %0d not aligned at delay %0d", p, d));
        else if (int'(delay[p]) != d)
          fail($sformatf("lane %0d delay %0d, expected %0d", p, delay[p], d));
      end else if (!skew_error[p] || aligned[p]) begin
        fail($sformatf("lane %0d at delay %0d without a skew error", p, d));
      end
    end
    for (int p = 0; p < NUM_PHYS; p++) begin
      if (!aligned[p]) continue;
      t = cycle - int'(delay[p]) - READ_LATENCY;
      if (rd_data[p] != pattern(p, t)) fail($sformatf("lane %0d read the wrong beat", p));
      if (rd_marker[p] != written_marker[p].exists(t)) fail($sformatf("lane %0d marker tag", p));
      if (rd_good[p] != (t < dark_from[p])) fail($sformatf("lane %0d good tag", p));
      reads_checked++;
    end
  endfunction

  int test_delays[$] = '{16, 17, 255, 254, 100, 15, 101, 256, 40, 200, 33};
  int step = 0;
  int form_time;
  int drops_before;

  // Lane 1's marker arrives damaged (position tag without a good count) once
  // in period 30 and twice in a row in periods 34 and 35
  function automatic bit damaged(int p);
    return p == 1 && (cycle / SPAN == 30 || cycle / SPAN == 34 || cycle / SPAN == 35);
  endfunction

  // Writes for this cycle. A dark lane has lost its valid input.
  function automatic void write_lanes();
    for (int p = 0; p < NUM_PHYS; p++) begin
      wr_valid[p] = cycle < dark_from[p];
      wr_good[p] = cycle < dark_from[p];
      wr_data[p] = pattern(p, cycle);
      wr_marker[p] = wr_valid[p] && markers_on[p] && modp(count()) == marker_phase[p];
      wr_marker_good[p] = wr_marker[p] && !damaged(p);
      if (wr_marker[p]) written_marker[p][cycle] = 1;
      if (wr_marker_good[p] && group_lanes[p] && !lane_reset[p] && !group_up) founder = p;

      // The count of the group read that this marker lands on
      wr_seq[p] = 8'(7 + seq_offset[p] +
                     (count() + ((phase_ref < 0) ? FORM_DELAY : join_delay(p))) / SPAN);
    end
  endfunction

  task automatic run_window();
    marker_phase[0] = 100;
    marker_phase[1] = 0;
    marker_phase[2] = 0;
    marker_phase[3] = 0;
    for (int p = 0; p < NUM_PHYS; p++) begin
      markers_on[p]   = (p == 0);
      stable_since[p] = 0;
      lane_drops[p]   = 0;
    end
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    bond_en = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check();

      // Group forms from lane 0's first marker, at phase 100
      if (cycle == 100 + 1 && phase_ref < 0 && group_up) begin
        phase_ref = modp(100 + FORM_DELAY);
        groups_formed++;
        marker_phase[1] = modp(phase_ref - CFG.DMIN);
        marker_phase[2] = modp(phase_ref - (CFG.DESKEW_DEPTH - 1));
        marker_phase[3] = modp(phase_ref - test_delays[0]);
        for (int p = 1; p < NUM_PHYS; p++) begin
          stable_since[p] = cycle;
          markers_on[p]   = 1;
        end
      end

      // Lane 3 walks through the window, both ends and past them
      if (cycle > 0 && cycle % (4 * SPAN) == SPAN / 3 && cycle < 48 * SPAN && phase_ref >= 0) begin
        step = (step + 1) % test_delays.size();
        marker_phase[3] = modp(phase_ref - test_delays[step]);
        stable_since[3] = cycle;
      end

      // Lane 1 reset for a while
      lane_reset[1] = (cycle >= 20 * SPAN + 50 && cycle < 20 * SPAN + 90);
      if (cycle == 20 * SPAN + 50) stable_since[1] = cycle + 100;

      // One damaged marker keeps the lane, two in a row drop it once
      if (cycle == 30 * SPAN) drops_before = lane_drops[1];
      if (cycle == 33 * SPAN && lane_drops[1] != drops_before)
        fail("one damaged marker dropped the lane");
      if (cycle == 34 * SPAN) begin
        drops_before = lane_drops[1];
        stable_since[1] = 35 * SPAN;
      end
      if (cycle == 38 * SPAN && lane_drops[1] != drops_before + 1)
        fail($sformatf("%0d drops after two damaged markers, expected 1",
                       lane_drops[1] - drops_before));

      // Mapped lanes stop: take-down after two periods, then re-forming
      if (cycle == 48 * SPAN) begin
        for (int p = 0; p < 3; p++) markers_on[p] = 0;
        form_time = -1;
      end
      if (cycle == 51 * SPAN + 300 && downs != 1) fail("no take-down after two idle periods");
      if (cycle == 52 * SPAN) begin
        markers_on[0]   = 1;
        marker_phase[0] = 333;
        stable_since[0] = cycle;
      end
      if (phase_ref < 0 && group_up && cycle > 52 * SPAN && cycle < 58 * SPAN) begin
        phase_ref = modp(333 + FORM_DELAY);
        groups_formed++;
        for (int p = 1; p < NUM_PHYS; p++) stable_since[p] = cycle;
      end
      if (cycle == 58 * SPAN) bond_en = 1'b0;
      if (cycle == 58 * SPAN + 2 && (group_up || downs != 2)) fail("bond_en clear kept the group");

      // Only lane 3 in the mask, as the spare of an accepted repair with
      // every mapped lane failed: it forms the group alone, and the others
      // join once their markers come back
      if (cycle == 59 * SPAN) begin
        for (int p = 0; p < 3; p++) markers_on[p] = 0;
        group_lanes = 4'b1000;
        bond_en = 1'b1;
        stable_since[3] = cycle;
      end
      if (phase_ref < 0 && group_up && cycle > 59 * SPAN) begin
        phase_ref = modp(marker_phase[3] + FORM_DELAY);
        groups_formed++;
      end
      if (cycle == 62 * SPAN) begin
        for (int p = 0; p < 3; p++) begin
          markers_on[p]   = 1;
          stable_since[p] = cycle;
        end
      end

      write_lanes();
    end

    if (groups_formed != 3) fail($sformatf("%0d groups formed, expected 3", groups_formed));
    if (skews < 2) fail("skew errors not reported");
    if (drops < 5) fail("alignment drops not reported");
    if (reads_checked < CYCLES) fail($sformatf("only %0d reads checked", reads_checked));
  endtask

  // The group's last aligned lane is lost while a lane of the mask is
  // pending for the next marker read. Each episode starts from one aligned
  // lane with the group at read phase 188 and reads in cycles 189 mod SPAN.
  task automatic run_spare_at_limit();
    int read_drop = -1;
    int down_at = -1;
    for (int p = 0; p < NUM_PHYS; p++) begin
      marker_phase[p] = 100;
      markers_on[p]   = (p == 0);
      stable_since[p] = 0;
      lane_drops[p]   = 0;
    end
    group_lanes = 4'b0001;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    bond_en = 1'b1;

    for (cycle = 0; cycle < 19 * SPAN; cycle++) begin
      @(negedge clk);
      check();
      if (phase_ref < 0 && group_up) begin
        phase_ref = modp(marker_phase[founder] + FORM_DELAY);
        groups_formed++;
        for (int p = 0; p < NUM_PHYS; p++) stable_since[p] = cycle;
      end

      // One-lane build: lane 0 loses its input 200 beats before its marker
      // of period 4 and drops at that read, so the idle limit falls on the
      // read of period 6. The spare is accepted 10 beats after the lost
      // marker and writes its first marker in period 6 at delay 40.
      if (cycle == 4 * SPAN + 100 - 200) dark_from[0] = cycle;
      if (cycle == 4 * SPAN + 110) group_lanes[3] = 1'b1;
      if (cycle == 5 * SPAN && lane_drops[0] != 1) fail("lane 0 not dropped at its lost marker");
      if (cycle == 5 * SPAN + 300) begin
        marker_phase[3] = modp(phase_ref - 40);
        markers_on[3]   = 1;
        stable_since[3] = cycle;
      end
      if (cycle == 6 * SPAN + 191 && !(group_up && aligned[3]))
        fail("spare not aligned at the read where the idle limit falls");

      // The spare, now the only aligned lane, is reset 50 beats before the
      // read of period 8, so the limit falls 50 beats before the read of
      // period 10. Lane 1 joins the mask and writes its first marker in
      // period 10 at delay 88, pending at the limit.
      if (cycle == 8 * SPAN + 139) begin
        if (!aligned[3]) fail("spare not aligned before its reset");
        lane_reset[3] = 1;
        markers_on[3] = 0;
      end
      if (cycle == 9 * SPAN) group_lanes[1] = 1'b1;
      if (cycle == 9 * SPAN + 300) begin
        marker_phase[1] = modp(phase_ref - 88);
        markers_on[1]   = 1;
        stable_since[1] = cycle;
      end
      if (cycle == 10 * SPAN + 191 && !(group_up && aligned[1]))
        fail("pending lane not aligned at the read after the idle limit");
      if (cycle == 11 * SPAN && downs != 0)
        fail("group taken down while a lane of the mask was pending");

      // Lane 1 is reset the same way in period 12, and lane 2 joins the mask
      // with markers of the wrong count, pending at the limit in period 14.
      // Its read fails, and the group goes down in the beat after that drop.
      if (cycle == 12 * SPAN + 139) begin
        lane_reset[1] = 1;
        markers_on[1] = 0;
      end
      if (cycle == 13 * SPAN) group_lanes[2] = 1'b1;
      if (cycle == 13 * SPAN + 300) begin
        marker_phase[2] = modp(phase_ref - 88);
        seq_offset[2]   = 5;
        markers_on[2]   = 1;
        stable_since[2] = 40 * SPAN;
      end
      if (align_drop[2] && read_drop < 0) read_drop = cycle;
      if (group_down && down_at < 0 && cycle >= 12 * SPAN) down_at = cycle;
      if (cycle == 15 * SPAN) begin
        if (read_drop < 0 || down_at != read_drop + 1)
          fail($sformatf("pending lane dropped in cycle %0d and group down in %0d", read_drop,
                         down_at));
        if (read_drop >= 0 && read_drop != 14 * SPAN + 190)
          fail($sformatf("pending lane dropped in cycle %0d, not at its read", read_drop));
      end

      write_lanes();
    end

    // Lane 2 forms the next group alone and aligns
    if (!aligned[2]) fail("lane 2 not aligned in its own group");
    if (groups_formed != 2) fail($sformatf("%0d groups formed, expected 2", groups_formed));
    if (downs != 1) fail($sformatf("%0d take-downs, expected 1", downs));
  endtask

  initial begin
    for (int p = 0; p < NUM_PHYS; p++) begin
      dark_from[p]  = CYCLES + 100;
      seq_offset[p] = 0;
    end
    if ($test$plusargs("spare_at_limit")) run_spare_at_limit();
    else run_window();
    $display("reads checked %0d, drops %0d, skew events %0d, take-downs %0d", reads_checked, drops,
             skews, downs);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  initial begin
    #10;
    #(4 * (CYCLES + 100));
    $display("watchdog: cycle %0d", cycle);
    $display("TEST FAILED");
    $fatal(1);
  end

endmodule
