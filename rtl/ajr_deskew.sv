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
  logic [COUNT_W-1:0] join_phase;
  logic [IDLE_W-1:0] idle_count;
  logic [NUM_PHYS-1:0] marker_write;
  logic [NUM_PHYS-1:0] founders;
  logic [SEQ_W-1:0] founder_seq;
  logic form;
  logic join_open;
  logic read_load;
  logic take_down;
  logic group_clear;
  logic any_group_lane_aligned;

  // Common write count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
    end else begin
      write_count <= write_count + COUNT_W'(1);
    end
  end

  // Forming the group
  assign founders = marker_write & group_lanes;
  assign form = bond_en && !group_up && (|founders);

  always_comb begin
    founder_seq = '0;
    for (int p = NUM_PHYS - 1; p >= 0; p--) begin
      if (founders[p]) begin
        founder_seq = wr_seq[p];
      end
    end
  end

  assign join_open = group_up || form;
  assign join_phase = group_up ? phase_ref : write_count + COUNT_W'(FORM_DELAY);

  // Marker reads and take-down
  assign read_load = group_up && (write_count == phase_ref + CHECK_LAG);
  assign any_group_lane_aligned = |(aligned & group_lanes);
  assign take_down = group_up && (!bond_en || (idle_count == IDLE_W'(IDLE_LIMIT - 1)));
  assign group_clear = take_down || !group_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_up <= 1'b0;
      phase_ref <= '0;
      expected_seq <= '0;
      idle_count <= '0;
      marker_beat <= 1'b0;
      group_down <= 1'b0;
    end else begin
      marker_beat <= read_load && !take_down;
      group_down  <= take_down;
      if (take_down) begin
        group_up   <= 1'b0;
        idle_count <= '0;
      end else if (form) begin
        group_up <= 1'b1;
        phase_ref <= join_phase;
        expected_seq <= founder_seq;
        idle_count <= '0;
      end else if (group_up) begin
        idle_count <= any_group_lane_aligned ? '0 : idle_count + IDLE_W'(1);
        if (marker_beat) begin
          expected_seq <= expected_seq + SEQ_W'(1);
        end
      end
    end
  end

  assign read_phase = MARKER_PHASE_W'(phase_ref);

  // Lanes
  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_lane
    ajr_deskew_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .write_count   (write_count),
        .join_open     (join_open),
        .join_phase    (join_phase),
        .group_clear   (group_clear && !form),
        .marker_check  (marker_beat),
        .expected_seq  (expected_seq),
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
        .marker_write  (marker_write[p]),
        .aligned       (aligned[p]),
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
`endif

endmodule
