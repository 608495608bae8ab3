// Deskew buffers and the bonding group.
// Every physical lane writes its aligned beats at one common write count.
// The group forms from the first good marker that a lane of the group mask
// (the mapped lanes and the spare of an accepted repair) writes, and fixes
// the read phase a window and the minimum delay later. Each lane then joins
// with the delay that brings its own marker to that phase, and the group
// checks every joined lane at each marker read.
module ajr_deskew #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG),
    localparam int unsigned DELAY_W = $clog2(CFG.DESKEW_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic bond_en,

    // Write side, per physical lane
    input logic [NUM_PHYS-1:0]                                         wr_valid,
    input logic [NUM_PHYS-1:0][         CFG.P-1:0][ajr_pkg::SYM_W-1:0] wr_data,
    input logic [NUM_PHYS-1:0]                                         wr_marker,
    input logic [NUM_PHYS-1:0]                                         wr_marker_good,
    input logic [NUM_PHYS-1:0][ajr_pkg::SEQ_W-1:0]                     wr_seq,
    input logic [NUM_PHYS-1:0]                                         wr_good,
    input logic [NUM_PHYS-1:0]                                         lane_reset,
    input logic [NUM_PHYS-1:0]                                         group_lanes,

    // Read side, per physical lane
    output logic [NUM_PHYS-1:0][         CFG.P-1:0][ajr_pkg::SYM_W-1:0] rd_data,
    output logic [NUM_PHYS-1:0]                                         rd_marker,
    output logic [NUM_PHYS-1:0][ajr_pkg::SEQ_W-1:0]                     rd_seq,
    output logic [NUM_PHYS-1:0]                                         rd_good,
    output logic [NUM_PHYS-1:0]                                         aligned,
    output logic [NUM_PHYS-1:0]                                         skew_error,
    output logic [NUM_PHYS-1:0][       DELAY_W-1:0]                     delay,

    // Group
    output logic                               group_up,
    output logic                               marker_beat,
    output logic [ajr_pkg::MARKER_PHASE_W-1:0] read_phase,
    output logic [         ajr_pkg::SEQ_W-1:0] expected_seq,

    // Events
    output logic [NUM_PHYS-1:0] align_drop,
    output logic [NUM_PHYS-1:0] skew_event,
    output logic                group_down
);

  import ajr_pkg::*;

  localparam int unsigned PERIOD = CFG.MARKER_PERIOD;
  localparam int unsigned COUNT_W = $clog2(PERIOD);
  localparam int unsigned FORM_DELAY = CFG.SKEW_BEATS + CFG.SKEW_MARGIN + CFG.DMIN;
  localparam int unsigned IDLE_LIMIT = 2 * PERIOD;
  localparam int unsigned IDLE_W = $clog2(IDLE_LIMIT + 1);

  // A marker written at t with delay D leaves the output register at
  // t + D + 2, so the group reads its markers two beats after the phase.
  localparam logic [COUNT_W-1:0] CHECK_LAG = COUNT_W'(1);

  logic [COUNT_W-1:0] write_count;
  logic [COUNT_W-1:0] phase_ref;
  logic [COUNT_W-1:0] shown_phase;
  logic [SEQ_W-1:0] expected_count;
  logic [SEQ_W-1:0] shown_seq;
  logic [COUNT_W-1:0] join_distance;
  logic [COUNT_W-1:0] distance_next;
  logic [DELAY_W-1:0] join_delay;
  logic join_in_range;
  logic [IDLE_W-1:0] idle_count;
  logic [NUM_PHYS-1:0] marker_ready;
  logic [NUM_PHYS-1:0] form_ready;
  logic [NUM_PHYS-1:0] founders;
  logic [NUM_PHYS-1:0] first_founder;
  logic [SEQ_W-1:0] founder_seq;
  logic form;
  logic read_load;
  logic take_down;
  logic any_group_lane_aligned;
  logic any_group_lane_pending;
  logic idle_expired;
  logic [NUM_PHYS-1:0] pending;

  // Common write count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
    end else begin
      write_count <= write_count + COUNT_W'(1);
    end
  end

  // Forming the group
  // The lanes' good states come late, so they enter the form signal last
  assign form_ready = (bond_en && !group_up) ? (marker_ready & group_lanes) : '0;
  assign form = |(form_ready & wr_good);
  assign founders = marker_ready & group_lanes & wr_good;

  // The lowest-numbered founder gives the count
  always_comb begin
    founder_seq = '0;
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      first_founder[p] = founders[p];
      for (int q = 0; q < p; q++) begin
        first_founder[p] &= !founders[q];
      end
      founder_seq |= first_founder[p] ? wr_seq[p] : '0;
    end
  end

  // Joining delay, the same for every lane. The founders' marker write is
  // read FORM_DELAY beats later, and a lane that writes a marker while the
  // group is up waits until the phase comes round. The distance from the
  // write count to the read phase and its window check are registered a
  // beat ahead: the phase is fixed while the group is up, so the distance
  // counts down, and a group that forms starts one below FORM_DELAY.
  assign distance_next = group_up ? join_distance - COUNT_W'(1) : COUNT_W'(FORM_DELAY - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_distance <= '0;
      join_in_range <= 1'b0;
    end else begin
      join_distance <= distance_next;
      join_in_range <= (distance_next >= COUNT_W'(CFG.DMIN)) &&
          (distance_next <= COUNT_W'(CFG.DESKEW_DEPTH - 1));
    end
  end

  assign join_delay = group_up ? DELAY_W'(join_distance) : DELAY_W'(FORM_DELAY);

  // Marker reads and take-down. A lane of the mask that is pending when the
  // idle count reaches its limit holds the group, because it is checked at
  // the next marker read, at most DESKEW_DEPTH + 2 beats later. The group
  // stays up if it aligns there and goes down in the next beat if it fails.
  assign read_load = group_up && (write_count == phase_ref + CHECK_LAG);
  assign any_group_lane_aligned = |(aligned & group_lanes);
  assign any_group_lane_pending = |(pending & group_lanes);
  assign idle_expired = idle_count == IDLE_W'(IDLE_LIMIT - 1);
  assign take_down = group_up && (!bond_en ||
      (idle_expired && !any_group_lane_aligned && !any_group_lane_pending));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_up <= 1'b0;
      idle_count <= '0;
      marker_beat <= 1'b0;
      group_down <= 1'b0;
    end else begin
      marker_beat <= read_load && !take_down;
      group_down  <= take_down;
      // The idle count is zero whenever the group is down
      if (take_down) begin
        group_up   <= 1'b0;
        idle_count <= '0;
      end else if (form) begin
        group_up <= 1'b1;
      end else if (group_up) begin
        if (any_group_lane_aligned) begin
          idle_count <= '0;
        end else if (!idle_expired) begin
          idle_count <= idle_count + IDLE_W'(1);
        end
      end
    end
  end

  // Read phase and expected count. While the group is down they follow the
  // write count and the founders every beat, so they hold the right values
  // once the group forms and the form signal, which comes late from the
  // lanes' good states, only reaches group_up and the lanes. Software sees
  // the values of the last group while the group is down.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_ref <= '0;
      expected_count <= '0;
      shown_phase <= '0;
      shown_seq <= '0;
    end else if (!group_up) begin
      phase_ref <= write_count + COUNT_W'(FORM_DELAY);
      expected_count <= founder_seq;
    end else if (take_down) begin
      shown_phase <= phase_ref;
      shown_seq   <= expected_count;
    end else if (marker_beat) begin
      expected_count <= expected_count + SEQ_W'(1);
    end
  end

  assign read_phase   = MARKER_PHASE_W'(group_up ? phase_ref : shown_phase);
  assign expected_seq = group_up ? expected_count : shown_seq;

  // Lanes
  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_lane
    ajr_deskew_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .write_count   (write_count[DELAY_W:0]),
        .group_up      (group_up),
        .take_down     (take_down),
        .form          (form),
        .join_delay    (join_delay),
        .join_in_range (join_in_range),
        .marker_check  (marker_beat),
        .expected_seq  (expected_count),
        .wr_valid      (wr_valid[p]),
        .wr_data       (wr_data[p]),
        .wr_marker     (wr_marker[p]),
        .wr_marker_good(wr_marker_good[p]),
        .wr_seq        (wr_seq[p]),
        .wr_good       (wr_good[p]),
        .lane_reset    (lane_reset[p]),
        .rd_data       (rd_data[p]),
        .rd_marker     (rd_marker[p]),
        .rd_seq        (rd_seq[p]),
        .rd_good       (rd_good[p]),
        .marker_ready  (marker_ready[p]),
        .aligned       (aligned[p]),
        .pending       (pending[p]),
        .skew_error    (skew_error[p]),
        .delay         (delay[p]),
        .align_drop    (align_drop[p]),
        .skew_event    (skew_event[p])
    );
  end

  // Build limits
  if ((1 << COUNT_W) != PERIOD) begin : g_period_check
    $error("MARKER_PERIOD must be a power of two");
  end
  if ((1 << DELAY_W) != CFG.DESKEW_DEPTH || CFG.DESKEW_DEPTH + 2 >= PERIOD) begin : g_depth_check
    $error("DESKEW_DEPTH must be a power of two below MARKER_PERIOD");
  end
  if (2 * FORM_DELAY - CFG.DMIN >= CFG.DESKEW_DEPTH) begin : g_window_check
    $error("DESKEW_DEPTH must hold 2W + DMIN + 1 beats");
  end

`ifndef SYNTHESIS
  phase_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) (group_up && !take_down) |=> $stable(
      phase_ref
  ));

  marker_beat_needs_group :
  assert property (@(posedge clk) disable iff (!rst_n) marker_beat |-> $past(group_up));

  aligned_needs_group :
  assert property (@(posedge clk) disable iff (!rst_n) (|aligned) |-> group_up);

  down_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) group_down |-> !group_up);

  distance_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) group_up |->
      join_distance == phase_ref - write_count && join_in_range == (
      join_distance >= COUNT_W'(CFG.DMIN) && join_distance <= COUNT_W'(CFG.DESKEW_DEPTH - 1)));

  idle_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !group_up |-> idle_count == '0);

  idle_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) idle_count <= IDLE_W'(IDLE_LIMIT - 1));

  one_first_founder :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      first_founder
  ) && ((|founders) == (|first_founder)));
`endif

endmodule
