// Deskew ordering: each beat is tagged with its write cycle, and an aligned
// lane must read out exactly the beat written its delay plus two beats ago
module deskew_order #(
    parameter int unsigned NUM_LANES = 1
) (
    input logic clk,
    input logic rst_in,

    input logic bond_en,
    input logic [NUM_LANES:0] wr_valid,
    input logic [NUM_LANES:0] wr_marker,
    input logic [NUM_LANES:0] wr_marker_good,
    input logic [NUM_LANES:0][ajr_pkg::SEQ_W-1:0] wr_seq,
    input logic [NUM_LANES:0] wr_good,
    input logic [NUM_LANES:0] lane_reset,
    input logic [NUM_LANES:0] group_lanes
);

  import ajr_pkg::*;

  // A marker every 32 beats and a 16-beat buffer, with the default's ratios
  // of window to minimum delay
  function automatic ajr_cfg_t tiny_cfg();
    ajr_cfg_t cfg;
    cfg = ajr_cfg_small(NUM_LANES, 16, 8);
    cfg.MARKER_PERIOD = 32;
    cfg.SKEW_BEATS = 2;
    cfg.SKEW_MARGIN = 1;
    cfg.DMIN = 4;
    cfg.DESKEW_DEPTH = 16;
    return cfg;
  endfunction

  localparam ajr_cfg_t CFG = tiny_cfg();
  localparam int unsigned NUM_PHYS = NUM_LANES + 1;
  localparam int unsigned DELAY_W = $clog2(CFG.DESKEW_DEPTH);
  localparam int unsigned TAG_W = 8;
  localparam int unsigned GOOD_BIT = TAG_W;
  localparam int unsigned MARKER_BIT = TAG_W + 1;
  localparam int unsigned BEAT_W = CFG.P * SYM_W;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && rst_in;

  // Beat tag, a cycle count that no reset touches
  logic [TAG_W-1:0] tag;

  always_ff @(posedge clk) tag <= tag + 1'b1;

  logic [NUM_PHYS-1:0][BEAT_W-1:0] wr_word;
  logic [NUM_PHYS-1:0][CFG.P-1:0][SYM_W-1:0] wr_data;

  always_comb begin
    for (int p = 0; p < NUM_PHYS; p++) begin
      wr_word[p] = '0;
      wr_word[p][TAG_W-1:0] = tag;
      wr_word[p][GOOD_BIT] = wr_valid[p] && wr_good[p] && !lane_reset[p];
      wr_word[p][MARKER_BIT] = wr_valid[p] && wr_marker[p] && !lane_reset[p];
      wr_data[p] = wr_word[p];
    end
  end

  logic [NUM_PHYS-1:0][CFG.P-1:0][SYM_W-1:0] rd_data;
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

  // Beats since each lane left idle, from its own state register, and beats
  // since reset. The RAM is not cleared by reset, and the write count starts
  // over, so a beat from before reset is never read in order.
  localparam int unsigned FILL_BEATS = 5;
  localparam int unsigned AGE_MAX = CFG.DESKEW_DEPTH + 4;
  localparam int unsigned COUNT_W = $clog2(CFG.MARKER_PERIOD);

  logic [4:0] age = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (32'(age) != AGE_MAX) begin
      age <= age + 1'b1;
    end
  end

  logic [NUM_PHYS-1:0] idle;
  logic [NUM_PHYS-1:0] pending;
  logic [NUM_PHYS-1:0] state_known;
  logic [NUM_PHYS-1:0][2:0] joined_beats;
  logic [NUM_PHYS-1:0][COUNT_W-1:0] since_join;

  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_state
    assign idle[p] = (dut.g_lane[p].u_lane.state == 2'd0);
    assign pending[p] = (dut.g_lane[p].u_lane.state == 2'd1);
    assign state_known[p] = (dut.g_lane[p].u_lane.state != 2'd3);
    assign since_join[p] = dut.write_count - dut.phase_ref + COUNT_W'(delay[p]);
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHYS; p++) begin
      if (!rst_n || idle[p]) begin
        joined_beats[p] <= '0;
      end else if (joined_beats[p] != 3'(FILL_BEATS)) begin
        joined_beats[p] <= joined_beats[p] + 1'b1;
      end
    end
  end

  // A joined lane only ever takes a RAM word in the cycle after its read,
  // because the wrapper leaves rdata undefined at every other time
  logic [NUM_PHYS-1:0] entry_fresh_q;

  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_fresh
    always_ff @(posedge clk) entry_fresh_q[p] <= dut.g_lane[p].u_lane.entry_fresh;
  end

  logic [NUM_PHYS-1:0] in_order;
  logic [NUM_PHYS-1:0] lane_invariant;

  always_comb begin
    for (int p = 0; p < NUM_PHYS; p++) begin
      logic [BEAT_W-1:0] word;
      word = rd_data[p];
      in_order[p] = idle[p] || joined_beats[p] != 3'(FILL_BEATS) ||
          32'(age) < 32'(delay[p]) + 2 ||
          (word[TAG_W-1:0] == tag - TAG_W'(delay[p]) - TAG_W'(2) &&
           rd_good[p] == word[GOOD_BIT] && rd_marker[p] == word[MARKER_BIT]);

      // A joined lane reaches the group check delay + 2 beats after it
      // joined, and only then turns aligned
      lane_invariant[p] = state_known[p] && (idle[p] || (group_up && 32'(delay[p]) >= CFG.DMIN));
      if (pending[p]) begin
        lane_invariant[p] &= since_join[p] != '0 && 32'(since_join[p]) <= 32'(delay[p]) + 2 &&
            32'(since_join[p]) <= 32'(age) &&
            32'(joined_beats[p]) == ((32'(since_join[p]) - 1 < FILL_BEATS) ?
                                     32'(since_join[p]) - 1 : FILL_BEATS);
      end
      if (aligned[p]) begin
        lane_invariant[p] &= joined_beats[p] == 3'(FILL_BEATS) && 32'(age) >= 32'(delay[p]) + 2 &&
            entry_fresh_q[p];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      joined_reads_in_order : assert (&in_order);
      lane_state_consistent : assert (&lane_invariant);
      check_at_phase : assert (!marker_beat || dut.write_count == dut.phase_ref + COUNT_W'(2));

      // The joining distance is counted down a beat ahead of the write count
      distance_ahead :
      assert (!group_up || (dut.join_distance == dut.phase_ref - dut.write_count &&
          dut.join_in_range == (32'(dut.join_distance) >= CFG.DMIN &&
          32'(dut.join_distance) <= CFG.DESKEW_DEPTH - 1)));
    end
  end

endmodule
