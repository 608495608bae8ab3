// Deskew buffer of the two-lane build (2 + 1 lanes, P = 32, 8 taps), laid
// out whole with its shared aligner, because the shipped one is past the
// size of a whole layout
module ajr_deskew_p32_l2 #(
    localparam ajr_pkg::ajr_cfg_t CFG = ajr_pkg::ajr_cfg_small(2, 32, 8),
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

  ajr_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk           (clk),
      .rst_n         (rst_n),
      .bond_en       (bond_en),
      .wr_valid      (wr_valid),
      .wr_data       (wr_data),
      .wr_marker     (wr_marker),
      .wr_marker_good(wr_marker_good),
      .wr_seq        (wr_seq),
      .wr_good       (wr_good),
      .lane_reset    (lane_reset),
      .group_lanes   (group_lanes),
      .rd_data       (rd_data),
      .rd_marker     (rd_marker),
      .rd_seq        (rd_seq),
      .rd_good       (rd_good),
      .aligned       (aligned),
      .skew_error    (skew_error),
      .delay         (delay),
      .group_up      (group_up),
      .marker_beat   (marker_beat),
      .read_phase    (read_phase),
      .expected_seq  (expected_seq),
      .align_drop    (align_drop),
      .skew_event    (skew_event),
      .group_down    (group_down)
  );

endmodule
