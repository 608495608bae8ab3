// Crossbar selection and erasure, for any map and lane state
module xbar_map #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned P = 16
) (
    input logic clk,
    input logic rst_in,

    input logic [NUM_LANES-1:0][ajr_pkg::PHYS_W-1:0] map_active,
    input logic [3:0] lanes_active,
    input logic [NUM_LANES:0][P-1:0][ajr_pkg::SYM_W-1:0] rd_data,
    input logic [NUM_LANES:0] rd_good,
    input logic [NUM_LANES:0] aligned,
    input logic [NUM_LANES:0] good_now,
    input logic [NUM_LANES:0] failed,
    input logic [NUM_LANES:0][ajr_pkg::LANE_ID_W-1:0] marker_id,
    input logic group_up,
    input logic marker_beat
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(NUM_LANES, P, 8);
  localparam int unsigned NUM_PHYS = NUM_LANES + 1;
  localparam int unsigned BEAT_W = P * SYM_W;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && rst_in;

  logic m_axis_tvalid;
  logic [NUM_LANES*BEAT_W-1:0] m_axis_tdata;
  logic [NUM_LANES-1:0] m_axis_tuser;
  logic [NUM_PHYS-1:0] erased_beat;

  ajr_xbar #(
      .CFG(CFG)
  ) dut (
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

  // Inputs of the beat that the output register holds
  logic [NUM_LANES-1:0][PHYS_W-1:0] map_seen;
  logic [NUM_PHYS-1:0][BEAT_W-1:0] data_seen;
  logic [NUM_PHYS-1:0][LANE_ID_W-1:0] id_seen;
  logic [3:0] lanes_seen;
  logic seen_valid;

  always_ff @(posedge clk) begin
    map_seen   <= map_active;
    data_seen  <= rd_data;
    id_seen    <= marker_id;
    lanes_seen <= lanes_active;
    seen_valid <= rst_n;
  end

  // One lane per physical source, data from its own source
  logic [NUM_LANES-1:0] zero_when_erased;
  logic [NUM_LANES-1:0] from_own_source;
  logic shared_source;

  always_comb begin
    shared_source = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      zero_when_erased[l] = !m_axis_tuser[l] || (m_axis_tdata[l*BEAT_W+:BEAT_W] == '0);
      from_own_source[l] = m_axis_tuser[l] ||
          (32'(map_seen[l]) < NUM_PHYS && m_axis_tdata[l*BEAT_W+:BEAT_W] == data_seen[map_seen[l]] &&
           id_seen[map_seen[l]] == LANE_ID_W'(l) && 32'(l) < 32'(lanes_seen));
      for (int m = l + 1; m < NUM_LANES; m++) begin
        if (!m_axis_tuser[l] && !m_axis_tuser[m] && map_seen[l] == map_seen[m]) begin
          shared_source = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      erased_lane_zero : assert (&zero_when_erased);
      idle_beat_blank : assert (m_axis_tvalid || (m_axis_tuser == '1 && m_axis_tdata == '0));
    end
    if (rst_n && seen_valid) begin
      unflagged_from_own_lane : assert (&from_own_source);
      one_lane_per_source : assert (!shared_source);
    end
  end

endmodule
