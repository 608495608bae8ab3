// Logical-to-physical crossbar and the bonded output stage
module ajr_xbar #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG),
    localparam int unsigned TDATA_W = CFG.NUM_LANES * CFG.P * ajr_pkg::SYM_W
) (
    input logic clk,
    input logic rst_n,

    // Active map and lane count
    input logic [CFG.NUM_LANES-1:0][ajr_pkg::PHYS_W-1:0] map_active,
    input logic [              3:0]                      lanes_active,

    // Deskew read side and lane state, per physical lane
    input logic [NUM_PHYS-1:0][             CFG.P-1:0][ajr_pkg::SYM_W-1:0] rd_data,
    input logic [NUM_PHYS-1:0]                                             rd_good,
    input logic [NUM_PHYS-1:0]                                             aligned,
    input logic [NUM_PHYS-1:0]                                             good_now,
    input logic [NUM_PHYS-1:0]                                             failed,
    input logic [NUM_PHYS-1:0][ajr_pkg::LANE_ID_W-1:0]                     marker_id,

    // Group
    input logic group_up,
    input logic marker_beat,

    // Bonded output
    output logic                     m_axis_tvalid,
    output logic [      TDATA_W-1:0] m_axis_tdata,
    output logic [CFG.NUM_LANES-1:0] m_axis_tuser,
    output logic [     NUM_PHYS-1:0] erased_beat
);

  import ajr_pkg::*;

  localparam int unsigned L = CFG.NUM_LANES;
  localparam int unsigned BEAT_W = CFG.P * SYM_W;

  logic beat_valid;
  logic [L-1:0][NUM_PHYS-1:0] select;
  logic [L-1:0] lane_ok;
  logic [L-1:0] lane_counted;
  logic [L-1:0][BEAT_W-1:0] lane_data;
  logic [NUM_PHYS-1:0] erased;

  // The group delivers from its first marker read on, so the first valid beat
  // is the partner's beat right after a marker on every lane
  logic reading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= 1'b0;
    end else if (!group_up) begin
      reading <= 1'b0;
    end else if (marker_beat) begin
      reading <= 1'b1;
    end
  end

  assign beat_valid = group_up && reading && !marker_beat;

  // Selection and erasure per logical lane
  always_comb begin
    for (int l = 0; l < L; l++) begin
      lane_ok[l] = 1'b0;
      lane_data[l] = '0;
      lane_counted[l] = (l < int'(lanes_active));
      for (int p = 0; p < NUM_PHYS; p++) begin
        select[l][p] = (map_active[l] == PHYS_W'(p));
        if (select[l][p]) begin
          lane_ok[l] = lane_counted[l] && aligned[p] && rd_good[p] && good_now[p] && !failed[p] &&
              (marker_id[p] == LANE_ID_W'(l));
          lane_data[l] = rd_data[p];
        end
      end
    end
  end

  // Erased beats per physical lane
  always_comb begin
    erased = '0;
    for (int p = 0; p < NUM_PHYS; p++) begin
      for (int l = 0; l < L; l++) begin
        if (select[l][p] && lane_counted[l] && !lane_ok[l]) begin
          erased[p] = 1'b1;
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tuser  <= '1;
      m_axis_tdata  <= '0;
      erased_beat   <= '0;
    end else begin
      m_axis_tvalid <= beat_valid;
      erased_beat   <= beat_valid ? erased : '0;
      for (int l = 0; l < L; l++) begin
        m_axis_tuser[l] <= !(beat_valid && lane_ok[l]);
        m_axis_tdata[l*BEAT_W+:BEAT_W] <= (beat_valid && lane_ok[l]) ? lane_data[l] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  // An unflagged lane carries the beat of its mapped physical lane, whose
  // marker ID is that logical lane
  logic [L-1:0][BEAT_W-1:0] source_data;
  logic [L-1:0] source_id_ok;

  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      source_data[l]  <= '0;
      source_id_ok[l] <= 1'b0;
      for (int p = 0; p < NUM_PHYS; p++) begin
        if (map_active[l] == PHYS_W'(p)) begin
          source_data[l]  <= rd_data[p];
          source_id_ok[l] <= marker_id[p] == LANE_ID_W'(l);
        end
      end
    end
  end

  for (genvar l = 0; l < L; l++) begin : g_source_checks
    unflagged_from_mapped_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        !m_axis_tuser[l] |-> source_id_ok[l] && m_axis_tdata[l*BEAT_W+:BEAT_W] == source_data[l]);
  end

  // Unflagged lanes are counted and take distinct physical lanes
  logic [L-1:0][PHYS_W-1:0] source_phys;
  logic [L-1:0] source_counted;
  logic source_shared;

  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      source_phys[l] <= map_active[l];
      source_counted[l] <= l < int'(lanes_active);
    end
  end

  always_comb begin
    source_shared = 1'b0;
    for (int a = 0; a < L; a++) begin
      for (int b = a + 1; b < L; b++) begin
        if (!m_axis_tuser[a] && !m_axis_tuser[b] && source_phys[a] == source_phys[b]) begin
          source_shared = 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < L; l++) begin : g_source_count_checks
    unflagged_lane_counted :
    assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tuser[l] |-> source_counted[l]);
  end

  unflagged_sources_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !source_shared);

  logic map_one_to_one;

  always_comb begin
    map_one_to_one = 1'b1;
    for (int a = 0; a < L; a++) begin
      for (int b = a + 1; b < L; b++) begin
        if (map_active[a] == map_active[b] && map_active[a] < PHYS_W'(NUM_PHYS)) begin
          map_one_to_one = 1'b0;
        end
      end
    end
  end

  for (genvar l = 0; l < L; l++) begin : g_lane_checks
    erased_lane_is_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tuser[l] |-> (m_axis_tdata[l*BEAT_W+:BEAT_W] == '0));
  end

  map_is_one_to_one :
  assert property (@(posedge clk) disable iff (!rst_n) map_one_to_one);

  idle_beat_is_blank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axis_tvalid |-> ((m_axis_tuser == '1) && (m_axis_tdata == '0)));
`endif

endmodule
