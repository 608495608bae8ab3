// Map commit checker of the lane manager.
// A commit is captured in the cycle after the request and checked in the
// next one against the state that the repair engine leaves at the end of that
// cycle, so a reservation raised in the same cycle already counts. The owner
// applies the captured map and count only when the result is COMMIT_OK.
module ajr_lane_mgr_commit #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG)
) (
    input logic clk,
    input logic rst_n,

    input logic                            commit,
    input logic [7:0][ajr_pkg::PHYS_W-1:0] map_shadow,
    input logic [3:0]                      lanes_shadow,

    // State after this cycle's repair step
    input logic [     CFG.NUM_LANES-1:0][ajr_pkg::PHYS_W-1:0] map_current,
    input logic [          NUM_PHYS-1:0]                      blocked,
    input logic                                               outstanding,
    input logic [ajr_pkg::LOGICAL_W-1:0]                      outstanding_logical,

    input logic [NUM_PHYS-1:0]                         marker_lock,
    input logic [NUM_PHYS-1:0][ajr_pkg::LANE_ID_W-1:0] marker_id,

    output logic                                                                 check_valid,
    output ajr_pkg::ajr_commit_result_e                                          check_result,
    output logic                        [CFG.NUM_LANES-1:0][ajr_pkg::PHYS_W-1:0] check_map,
    output logic                        [              3:0]                      check_lanes
);

  import ajr_pkg::*;

  // Lane vectors padded to every index value, so no dynamic read passes the end
  localparam int unsigned SLOTS = 1 << PHYS_W;

  logic [SLOTS-1:0] blocked_all;
  logic [SLOTS-1:0] marker_lock_all;
  logic [SLOTS-1:0][LANE_ID_W-1:0] marker_id_all;

  always_comb begin
    blocked_all = SLOTS'(blocked);
    marker_lock_all = SLOTS'(marker_lock);
    marker_id_all = '0;
    marker_id_all[NUM_PHYS-1:0] = marker_id;
  end

  // Capture

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
        check_map[l] <= map_shadow[l];
      end
      check_lanes <= lanes_shadow;
    end
  end

  // Checks

  logic [CFG.NUM_LANES-1:0] entry_used;
  logic                     missing;
  logic                     clash;
  logic                     reserved_hit;
  logic                     duplicate_id;
  logic                     bad_count;

  always_comb begin
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      entry_used[l] = (check_map[l] != PHYS_NONE);
    end
  end

  always_comb begin
    missing = 1'b0;
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      if (entry_used[l] && 32'(check_map[l]) >= NUM_PHYS) begin
        missing = 1'b1;
      end
    end
  end

  always_comb begin
    clash = 1'b0;
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      for (int m = l + 1; m < int'(CFG.NUM_LANES); m++) begin
        if (entry_used[l] && check_map[l] == check_map[m]) begin
          clash = 1'b1;
        end
      end
    end
  end

  // The logical lane under repair keeps its entry until the repair ends
  always_comb begin
    reserved_hit = 1'b0;
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      if (entry_used[l] && 32'(check_map[l]) < NUM_PHYS && check_map[l] != map_current[l] &&
          blocked_all[check_map[l]]) begin
        reserved_hit = 1'b1;
      end
      if (outstanding && outstanding_logical == LOGICAL_W'(l) &&
          check_map[l] != map_current[l]) begin
        reserved_hit = 1'b1;
      end
    end
  end

  always_comb begin
    duplicate_id = 1'b0;
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      for (int m = l + 1; m < int'(CFG.NUM_LANES); m++) begin
        if (entry_used[l] && entry_used[m] && 32'(check_map[l]) < NUM_PHYS &&
            32'(check_map[m]) < NUM_PHYS && check_map[l] != check_map[m] &&
            marker_lock_all[check_map[l]] && marker_lock_all[check_map[m]] &&
            marker_id_all[check_map[l]] == marker_id_all[check_map[m]]) begin
          duplicate_id = 1'b1;
        end
      end
    end
  end

  assign bad_count = (check_lanes == '0) || (32'(check_lanes) > CFG.NUM_LANES);

  always_comb begin
    if (missing) begin
      check_result = COMMIT_MISSING_LANE;
    end else if (clash) begin
      check_result = COMMIT_NOT_ONE2ONE;
    end else if (reserved_hit) begin
      check_result = COMMIT_RESERVED;
    end else if (duplicate_id) begin
      check_result = COMMIT_DUP_ID;
    end else if (bad_count) begin
      check_result = COMMIT_BAD_COUNT;
    end else begin
      check_result = COMMIT_OK;
    end
  end

`ifndef SYNTHESIS
  // An accepted map is one-to-one and names only real lanes
  a_accepted_map_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid && check_result == COMMIT_OK |-> !missing && !clash);
`endif

endmodule
