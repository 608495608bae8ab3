// Deskew-and-remap path testbench: one marker unit per physical lane, the
// deskew buffers and the crossbar, driven with symbol beats from a partner
// and channel model. The scoreboard checks every unflagged output word
// against the payload that the partner sent on that logical lane.
module tb_bond #(
    parameter int unsigned P_SYMBOLS = 32,
    parameter int unsigned PERIOD = 512,
    parameter int unsigned LANES = 8
);

  import ajr_pkg::*;

  function automatic ajr_cfg_t make_cfg();
    ajr_cfg_t cfg;
    cfg = ajr_cfg_small(LANES, P_SYMBOLS, 8);
    cfg.MARKER_PERIOD = PERIOD;
    return cfg;
  endfunction

  localparam ajr_cfg_t CFG = make_cfg();
  localparam int unsigned P = P_SYMBOLS;
  localparam int unsigned NUM_PHYS = LANES + 1;
  localparam int unsigned BEAT_W = P * SYM_W;
  localparam int unsigned DELAY_W = $clog2(CFG.DESKEW_DEPTH);
  localparam int unsigned HISTORY = 4096;

  // Run options
  int unsigned SCENARIO = 0;
  int unsigned OFFSET = 0;
  int unsigned PERIODS = 24;
  int CYCLES;

  // Scenarios
  localparam int unsigned SC_SKEW_LATE = 0;
  localparam int unsigned SC_LANE_LOSS = 1;
  localparam int unsigned SC_ONE_LANE = 2;
  localparam int unsigned SC_MAP = 3;
  localparam int unsigned SC_SPARE_SWITCH = 4;
  localparam int unsigned SC_REGROUP = 5;
  localparam int unsigned SC_FALSE_LOCK = 6;
  localparam int unsigned SC_RESETS = 7;
  localparam int unsigned SC_SKEW_EARLY = 8;
  localparam int unsigned SC_RESTART = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Lane-level inputs, as the lane wrapper would form them
  logic [NUM_PHYS-1:0] signal = '0;
  logic [NUM_PHYS-1:0] soft_reset = '0;
  logic [NUM_PHYS-1:0] failed = '0;
  logic [NUM_PHYS-1:0][P-1:0][SYM_W-1:0] rx_data;
  logic bond_en = 1'b0;
  logic [LANES-1:0][PHYS_W-1:0] map_active;
  logic [3:0] lanes_active = 4'(LANES);

  logic [NUM_PHYS-1:0] beat_valid;
  logic [NUM_PHYS-1:0][P-1:0][SYM_W-1:0] beat_data;
  logic [NUM_PHYS-1:0] beat_marker;
  logic [NUM_PHYS-1:0] beat_marker_good;
  logic [NUM_PHYS-1:0][SEQ_W-1:0] beat_seq;
  logic [NUM_PHYS-1:0] locked;
  logic [NUM_PHYS-1:0][LANE_ID_W-1:0] marker_id;
  logic [NUM_PHYS-1:0] good_marker;
  logic [NUM_PHYS-1:0] bad_marker;
  logic [NUM_PHYS-1:0] crc_error;
  logic [NUM_PHYS-1:0] lock_loss;
  logic [NUM_PHYS-1:0] id_mismatch;
  logic [NUM_PHYS-1:0] good_now;
  logic [NUM_PHYS-1:0] mapped;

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

  logic m_axis_tvalid;
  logic [LANES*BEAT_W-1:0] m_axis_tdata;
  logic [LANES-1:0] m_axis_tuser;
  logic [NUM_PHYS-1:0] erased_beat;

  // Marker units
  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_marker
    ajr_marker #(
        .CFG(CFG)
    ) u_marker (
        .clk          (clk),
        .rst_n        (rst_n),
        .soft_reset   (soft_reset[p]),
        .in_valid     (signal[p] && !soft_reset[p]),
        .in_data      (rx_data[p]),
        .force_unlock (!signal[p] || soft_reset[p]),
        .hunt_restart (1'b0),
        .hunt_id      ('0),
        .hunt_id_valid(1'b0),
        .out_valid    (beat_valid[p]),
        .out_data     (beat_data[p]),
        .out_marker   (beat_marker[p]),
        .out_marker_good(beat_marker_good[p]),
        .out_seq      (beat_seq[p]),
        .locked       (locked[p]),
        .locked_next  (),
        .marker_id    (marker_id[p]),
        .good_marker  (good_marker[p]),
        .bad_marker   (bad_marker[p]),
        .crc_error    (crc_error[p]),
        .lock_loss    (lock_loss[p]),
        .id_mismatch  (id_mismatch[p])
    );

    assign good_now[p] = locked[p] && signal[p] && !soft_reset[p] && !failed[p];
  end

  always_comb begin
    mapped = '0;
    for (int l = 0; l < LANES; l++) begin
      if (map_active[l] < PHYS_W'(NUM_PHYS)) mapped[map_active[l]] = 1'b1;
    end
  end

  ajr_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk         (clk),
      .rst_n       (rst_n),
      .bond_en     (bond_en),
      .wr_valid    (beat_valid),
      .wr_data     (beat_data),
      .wr_marker   (beat_marker),
      .wr_marker_good(beat_marker_good),
      .wr_seq      (beat_seq),
      .wr_good     (good_now),
      .lane_reset  (soft_reset),
      .group_lanes (mapped),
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

  ajr_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk          (clk),
      .rst_n        (rst_n),
      .map_active   (map_active),
      .lanes_active (lanes_active),
      .rd_data      (rd_data),
      .rd_good      (rd_good),
      .aligned      (aligned),
      .good_now     (good_now),
      .failed       (failed),
      .marker_id    (marker_id),
      .group_up     (group_up),
      .marker_beat  (marker_beat),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .erased_beat  (erased_beat)
  );

  // Partner: per logical lane PRBS31 payload, markers on every lane in the
  // same transmit beat
  bit [30:0] prbs[LANES+1];
  logic [BEAT_W-1:0] tx_history[LANES][HISTORY];
  bit tx_marker_history[HISTORY];
  int tx_phase = 0;
  int unsigned seq_base = 40;
  bit send_markers = 1;
  logic [LANES-1:0][BEAT_W-1:0] tx_beat;

  function automatic logic [7:0] crc8(logic [11:0] message);
    logic [7:0] c = 8'hFF;
    for (int i = 11; i >= 0; i--) begin
      if (c[7] ^ message[i]) c = {c[6:0], 1'b0} ^ 8'h07;
      else c = {c[6:0], 1'b0};
    end
    return c;
  endfunction

  function automatic logic [BEAT_W-1:0] prbs_beat(int lane);
    logic [BEAT_W-1:0] b;
    for (int i = 0; i < BEAT_W; i++) begin
      b[i] = prbs[lane][30] ^ prbs[lane][27];
      prbs[lane] = {prbs[lane][29:0], b[i]};
    end
    return b;
  endfunction

  function automatic logic [BEAT_W-1:0] marker_beat_symbols(int lane, int unsigned seq);
    logic [BEAT_W-1:0] b;
    logic [31:0] header;
    header = {MARKER_SYNC, 4'(lane), 8'(seq), crc8({4'(lane), 8'(seq)})};
    for (int k = 0; k < P; k++) begin
      if (k < 32) b[k*SYM_W+:SYM_W] = header[31-k] ? SYM_P3 : SYM_M3;
      else b[k*SYM_W+:SYM_W] = (k % 2 == 0) ? SYM_P3 : SYM_M3;
    end
    return b;
  endfunction

  function automatic void partner_beat(int t);
    bit is_marker;
    is_marker = send_markers && (((t - tx_phase) % PERIOD + PERIOD) % PERIOD == 0);
    for (int l = 0; l < LANES; l++) begin
      if (is_marker) tx_beat[l] = marker_beat_symbols(l, seq_base + (t - tx_phase) / PERIOD);
      else tx_beat[l] = prbs_beat(l);
      tx_history[l][t%HISTORY] = tx_beat[l];
    end
    tx_marker_history[t%HISTORY] = is_marker;
  endfunction

  // Channel: physical lane p carries logical lane source[p] through its own
  // symbol delay, or noise when it has no source or no signal
  int source[NUM_PHYS];
  byte unsigned channel[NUM_PHYS][$];

  function automatic void channel_push(int p);
    logic [BEAT_W-1:0] b;
    if (source[p] >= 0 && signal[p]) b = tx_beat[source[p]];
    else b = prbs_beat(LANES);
    for (int k = 0; k < P; k++) channel[p].push_back(byte'(b[k*SYM_W+:SYM_W]));
  endfunction

  function automatic void set_delay(int p, int symbols);
    while (channel[p].size() < symbols) channel[p].push_front(8'(prbs_beat(LANES) & 3));
    while (channel[p].size() > symbols) void'(channel[p].pop_front());
  endfunction

  // Scoreboard
  int cycle = 0;
  int errors = 0;
  int latency = -1;
  int checked_words = 0;
  int erased_words[LANES];
  int clean_erasures[LANES];
  int group_downs = 0;
  int align_drops = 0;
  int marker_beats = 0;
  bit [LANES-1:0] must_be_clean = '0;
  bit settle = 0;
  logic [NUM_PHYS-1:0][DELAY_W-1:0] delay_seen;
  bit [NUM_PHYS-1:0] delay_known = '0;
  bit in_reset = 1;
  bit previous_tvalid = 0;

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("cycle %0d: %s", cycle, what);
  endfunction

  function automatic int latest_marker_before(int t);
    for (int back = 0; back < PERIOD + 8; back++) begin
      if (t - back >= 0 && tx_marker_history[(t-back)%HISTORY]) return t - back;
    end
    return -1;
  endfunction

  function automatic void score();
    int t;
    int lane_p;
    if (in_reset) begin
      if (m_axis_tvalid || m_axis_tuser != '1 || m_axis_tdata != '0) fail("output active in reset");
      latency = -1;
      return;
    end
    if (!m_axis_tvalid) begin
      if (m_axis_tuser != '1 || m_axis_tdata != '0) fail("idle beat not blank");
      if (latency >= 0) begin
        t = cycle - latency;
        if (!tx_marker_history[t%HISTORY]) begin
          // Group taken down
          latency = -1;
        end else begin
          marker_beats++;
        end
      end else if (previous_tvalid) begin
        t = latest_marker_before(cycle - 3);
        if (t < 0) fail("marker beat without a marker sent");
        else latency = cycle - t;
        marker_beats++;
      end
      return;
    end
    // The first valid beat of a group follows its first marker beat
    if (latency < 0 && !previous_tvalid) begin
      t = latest_marker_before(cycle - 4);
      if (t < 0) fail("first marker beat without a marker sent");
      else latency = cycle - 1 - t;
      marker_beats++;
    end
    for (int l = 0; l < LANES; l++) begin
      if (m_axis_tuser[l]) begin
        erased_words[l]++;
        if (must_be_clean[l] && settle && latency >= 0) begin
          clean_erasures[l]++;
          if (clean_erasures[l] < 3) fail($sformatf("healthy lane %0d erased", l));
        end
        continue;
      end
      if (latency < 0) begin
        fail($sformatf("lane %0d unflagged before the first marker beat", l));
        continue;
      end
      t = cycle - latency;
      if (tx_marker_history[t%HISTORY]) begin
        fail($sformatf("lane %0d: marker beat left as payload", l));
        continue;
      end
      if (m_axis_tdata[l*BEAT_W+:BEAT_W] != tx_history[l][t%HISTORY]) begin
        fail($sformatf("lane %0d: word of transmit beat %0d wrong", l, t));
        continue;
      end
      checked_words++;
    end

    // Delays of healthy lanes never move while the group stays up
    for (int l = 0; l < LANES; l++) begin
      lane_p = map_active[l];
      if (lane_p < NUM_PHYS && must_be_clean[l] && settle && aligned[lane_p]) begin
        if (delay_known[lane_p] && delay[lane_p] != delay_seen[lane_p])
          fail($sformatf("delay of healthy lane %0d moved", lane_p));
        delay_seen[lane_p]  = delay[lane_p];
        delay_known[lane_p] = 1;
      end
    end
  endfunction

  // Scenario helpers
  function automatic void identity_map();
    for (int l = 0; l < LANES; l++) map_active[l] = PHYS_W'(l);
  endfunction

  function automatic void all_clean();
    must_be_clean = '1;
  endfunction

  int unsigned seed = 1;
  int skew_beats[NUM_PHYS];
  int skew_symbols[NUM_PHYS];
  int at;
  int expected_downs;
  bit spare_switched;
  int switch_lane;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%d", SCENARIO)) SCENARIO = 0;
    if (!$value$plusargs("offset=%d", OFFSET)) OFFSET = 0;
    if (!$value$plusargs("periods=%d", PERIODS)) PERIODS = 24;
    CYCLES = PERIODS * PERIOD;
    void'($urandom(seed));
    for (int l = 0; l <= LANES; l++) prbs[l] = 31'($urandom()) | 31'h1;
    identity_map();
    expected_downs = 0;
    spare_switched = 0;
    switch_lane = (LANES > 5) ? 5 : LANES - 1;

    // Sources and skews
    for (int p = 0; p < NUM_PHYS; p++) begin
      source[p] = (p < LANES) ? p : -1;
      skew_beats[p] = $urandom_range(0, 64);
      signal[p] = (p < LANES);
    end
    for (int p = 0; p < NUM_PHYS; p++) skew_symbols[p] = skew_beats[p] * P + OFFSET;

    // Exactly 64 beats between the founding lane and the last one, the
    // founder early in one case and late in the other
    if (SCENARIO == SC_SKEW_LATE) begin
      skew_symbols[0] = OFFSET;
      skew_symbols[LANES-1] = 64 * P + OFFSET;
    end
    if (SCENARIO == SC_SKEW_EARLY) begin
      for (int p = 0; p < LANES; p++) skew_symbols[p] = 64 * P + OFFSET;
      skew_symbols[LANES-1] = OFFSET;
      signal[LANES-1] = 1'b0;
    end
    if (SCENARIO == SC_SPARE_SWITCH) begin
      source[LANES] = switch_lane;
      signal[LANES] = 1'b1;
      skew_symbols[LANES] = ((skew_beats[switch_lane] + 40) % 65) * P + OFFSET;
    end
    if (SCENARIO == SC_FALSE_LOCK) send_markers = 0;
    for (int p = 0; p < NUM_PHYS; p++) set_delay(p, skew_symbols[p]);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 0;
    bond_en = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Outputs of this cycle
      score();
      previous_tvalid = m_axis_tvalid;
      if (group_down) group_downs++;
      align_drops += $countones(align_drop);

      // Scenario events
      at = cycle / PERIOD;
      if (cycle == 5 * PERIOD) begin
        settle = 1;
        all_clean();
        if (SCENARIO == SC_SKEW_EARLY) must_be_clean[LANES-1] = 0;
        if (SCENARIO == SC_FALSE_LOCK) must_be_clean = '0;
      end
      case (SCENARIO)
        SC_SKEW_EARLY: begin
          if (cycle == 4 * PERIOD) signal[LANES-1] = 1'b1;
          if (cycle == 8 * PERIOD) must_be_clean[LANES-1] = 1;
        end
        SC_LANE_LOSS: begin
          if (cycle == 6 * PERIOD + 100) begin
            signal[3] = 1'b0;
            must_be_clean[3] = 0;
          end
          if (cycle == 6 * PERIOD + 400) signal[3] = 1'b1;
          if (cycle == 8 * PERIOD + 77) begin
            failed[LANES-1] = 1'b1;
            must_be_clean[LANES-1] = 0;
          end
          if (cycle == 8 * PERIOD + 177) failed[LANES-1] = 1'b0;
          if (cycle == 11 * PERIOD) must_be_clean = '1;
        end
        SC_ONE_LANE: begin
          if (cycle == 6 * PERIOD + 33) begin
            for (int p = 0; p < LANES; p++) if (p != 2) signal[p] = 1'b0;
            must_be_clean = '0;
            must_be_clean[2] = 1;
          end
        end
        SC_MAP: begin
          if (cycle == 6 * PERIOD + 10) begin
            lanes_active = 4'(LANES / 2);
            for (int l = LANES / 2; l < LANES; l++) must_be_clean[l] = 0;
          end
          if (cycle == 7 * PERIOD + 200) begin
            lanes_active  = 4'(LANES - 1);
            map_active[1] = PHYS_NONE;
            must_be_clean = '0;
            for (int l = 0; l < LANES - 1; l++) must_be_clean[l] = (l != 1);
          end
          if (cycle == 8 * PERIOD + 300) begin
            map_active[2] = PHYS_W'(3);
            map_active[3] = PHYS_W'(2);
            must_be_clean[2] = 0;
            must_be_clean[3] = 0;
          end
          if (cycle == 9 * PERIOD + 50) begin
            identity_map();
            lanes_active = 4'(LANES);
            all_clean();
          end
        end
        SC_SPARE_SWITCH: begin
          if (cycle == 8 * PERIOD + 123) begin
            if (!aligned[LANES] || marker_id[LANES] != LANE_ID_W'(switch_lane))
              fail("spare not aligned with the duplicated ID before the switch");
            map_active[switch_lane] = PHYS_W'(LANES);
            spare_switched = 1;
          end
          if (cycle == 9 * PERIOD + 10) source[switch_lane] = -1;
        end
        SC_REGROUP: begin
          if (cycle == 6 * PERIOD + 20) begin
            signal = '0;
            must_be_clean = '0;
          end
          if (cycle == 9 * PERIOD) begin
            tx_phase = 137;
            seq_base = 200;
            for (int p = 0; p < LANES; p++) set_delay(p, (skew_beats[p] + 3) % 65 * P + OFFSET + 5);
            for (int p = 0; p < LANES; p++) signal[p] = 1'b1;
            expected_downs = 1;
          end
          if (cycle == 16 * PERIOD) all_clean();
        end
        SC_RESTART: begin
          // The partner restarts its markers a third of a period later while
          // every lane is locked. No lane may let a marker beat out as
          // payload, every lane must drop its lock at the first new marker,
          // and the group goes down and forms again at the new phase.
          if (cycle == 6 * PERIOD + 20) begin
            tx_phase = 6 * PERIOD + PERIOD / 3;
            seq_base = 8'h55;
            must_be_clean = '0;
            expected_downs = 1;
          end
          if (cycle == 6 * PERIOD + PERIOD / 3 + 100 && locked[LANES-1:0] != '0)
            fail($sformatf("lanes %b still locked after the restart", locked[LANES-1:0]));
          if (cycle == 14 * PERIOD) all_clean();
        end
        SC_RESETS: begin
          if (cycle == 6 * PERIOD + 61) begin
            soft_reset[4] = 1'b1;
            must_be_clean[4] = 0;
          end
          if (cycle == 6 * PERIOD + 111) soft_reset[4] = 1'b0;
          if (cycle == 9 * PERIOD) all_clean();
          if (cycle == 10 * PERIOD + 250) begin
            rst_n = 1'b0;
            in_reset = 1;
            settle = 0;
            delay_known = '0;
          end
          if (cycle == 10 * PERIOD + 260) begin
            rst_n = 1'b1;
            in_reset = 0;
          end
          if (cycle == 15 * PERIOD) settle = 1;
        end
        default: ;
      endcase

      // Partner and channel for the next cycle
      partner_beat(cycle);
      for (int p = 0; p < NUM_PHYS; p++) begin
        channel_push(p);
        for (int k = 0; k < P; k++) rx_data[p][k] = 2'(channel[p].pop_front());
      end
    end

    // Summary
    for (int l = 0; l < LANES; l++) begin
      if (must_be_clean[l] && clean_erasures[l] != 0)
        fail($sformatf("lane %0d: %0d erased while healthy", l, clean_erasures[l]));
    end
    if (SCENARIO == SC_FALSE_LOCK) begin
      if (marker_beats != 0 || checked_words != 0) fail("group formed on payload without markers");
    end else begin
      if (checked_words < (CYCLES / 4)) fail($sformatf("only %0d words checked", checked_words));
      if (marker_beats < 3) fail($sformatf("only %0d marker beats", marker_beats));
    end
    if (group_downs != expected_downs)
      fail($sformatf("%0d group take-downs, expected %0d", group_downs, expected_downs));
    $display("scenario %0d: words checked %0d, marker beats %0d, take-downs %0d, drops %0d",
             SCENARIO, checked_words, marker_beats, group_downs, align_drops);
    for (int l = 0; l < LANES; l++) $display("  lane %0d erased %0d", l, erased_words[l]);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    #10;
    #(4 * (CYCLES + 100));
    $display("watchdog: cycle %0d", cycle);
    $display("TEST FAILED");
    $fatal(1);
  end

endmodule
