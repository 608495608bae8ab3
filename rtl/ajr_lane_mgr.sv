// Lane manager.
// We own the active map and lane count. Software commits a new map through
// the commit checker, and the repair engine moves a failed logical lane onto
// a spare. Both write the map in the same cycle only when the repair
// completes first and the checked commit then replaces the result whole.
// The manager also mirrors every lane's status to the link manager.
module ajr_lane_mgr #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    parameter type lane_status_t = ajr_pkg::ajr_lane_status_t,
    parameter type remap_req_t = ajr_pkg::ajr_remap_req_t,
    parameter type remap_rsp_t = ajr_pkg::ajr_remap_rsp_t,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Software
    input logic [ 7:0][ajr_pkg::PHYS_W-1:0] map_shadow,
    input logic [ 3:0]                      lanes_shadow,
    input logic                             commit,
    input logic                             repair_en,
    input logic [15:0]                      repair_timeout,
    input logic [15:0]                      repair_holdoff,
    input logic                             repair_release,

    // Lanes
    input lane_status_t [NUM_PHYS-1:0] lane_status,
    input logic         [NUM_PHYS-1:0] lane_reset,

    // Map and commit status
    output logic                        [         7:0][ajr_pkg::PHYS_W-1:0] map_active,
    output logic                        [         3:0]                      lanes_active,
    output logic                                                            commit_pending,
    output ajr_pkg::ajr_commit_result_e                                     commit_result,
    output logic                        [NUM_PHYS-1:0]                      mapped,
    output logic                        [NUM_PHYS-1:0]                      group_lanes,

    // Repair status and hunt control
    output logic                                                    repair_outstanding,
    output logic                                                    repair_pending,
    output remap_req_t                                              repair_req,
    output logic       [      NUM_PHYS-1:0]                         reserved,
    output logic       [      NUM_PHYS-1:0]                         held,
    output logic       [      NUM_PHYS-1:0]                         hold_failed,
    output logic       [      NUM_PHYS-1:0]                         hunt_restart,
    output logic       [      NUM_PHYS-1:0]                         hunt_restart_next,
    output logic       [      NUM_PHYS-1:0][ajr_pkg::LANE_ID_W-1:0] hunt_id,
    output logic       [      NUM_PHYS-1:0]                         hunt_id_valid,
    output logic       [      NUM_PHYS-1:0]                         repair_event,
    output logic       [ajr_pkg::CNT_W-1:0]                         rsp_dropped_count,

    // Interrupt causes, one-cycle pulses
    output logic [ajr_pkg::NUM_IRQ-1:0] irq_event,

    // Link manager
    output lane_status_t [NUM_PHYS-1:0] lm_status,
    output logic                        lm_req_valid,
    input  logic                        lm_req_ready,
    output remap_req_t                  lm_req,
    input  logic                        lm_rsp_valid,
    output logic                        lm_rsp_ready,
    input  remap_rsp_t                  lm_rsp
);

  import ajr_pkg::*;

  // Lane status, registered once for every decision here

  lane_status_t [NUM_PHYS-1:0] status;
  logic         [NUM_PHYS-1:0] in_reset;

  // A lane that has lost its lock stays aligned in the deskew unit until the
  // group's next marker read, while its marker ID already shows the new hunt
  // candidate. We report it aligned only while it is locked, so that the
  // link manager and software never see a lane aligned with an ID that it has
  // not locked to.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status   <= '0;
      in_reset <= '1;
    end else begin
      for (int p = 0; p < int'(NUM_PHYS); p++) begin
        status[p]         <= lane_status[p];
        status[p].aligned <= lane_status[p].aligned && lane_status[p].marker_lock;
      end
      in_reset <= lane_reset;
    end
  end

  // A lane held for its repair keeps showing failed once it has failed, also when a soft reset
  // restarts its health monitor, until the hold ends with the repair or a release
  logic [NUM_PHYS-1:0] failed_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_kept <= '0;
    end else begin
      for (int p = 0; p < int'(NUM_PHYS); p++) begin
        failed_kept[p] <= hold_failed[p] && (failed_kept[p] || lane_status[p].failed);
      end
    end
  end

  always_comb begin
    lm_status = status;
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      lm_status[p].failed = status[p].failed || failed_kept[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_rsp_ready <= 1'b0;
    end else begin
      lm_rsp_ready <= 1'b1;
    end
  end

  logic [NUM_PHYS-1:0]                healthy;
  logic [NUM_PHYS-1:0]                good;
  logic [NUM_PHYS-1:0]                relocked_own;
  logic [NUM_PHYS-1:0]                failed_now;
  logic [NUM_PHYS-1:0]                marker_lock;
  logic [NUM_PHYS-1:0][LANE_ID_W-1:0] marker_id;

  always_comb begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      healthy[p] = status[p].signal_detect && status[p].cdr_lock && !status[p].failed &&
                   !in_reset[p];
      good[p] = healthy[p] && status[p].marker_lock && status[p].aligned;
      relocked_own[p] = status[p].signal_detect && status[p].cdr_lock && !in_reset[p] &&
                        !lane_reset[p] && status[p].marker_lock;
      failed_now[p] = lane_status[p].failed;
      marker_lock[p] = status[p].marker_lock;
      marker_id[p] = status[p].marker_id;
    end
  end

  // Active map

  logic [CFG.NUM_LANES-1:0][PHYS_W-1:0] map;
  logic [CFG.NUM_LANES-1:0][PHYS_W-1:0] map_repaired;
  logic [CFG.NUM_LANES-1:0][PHYS_W-1:0] map_next;

  always_comb begin
    mapped = '0;
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      if (32'(map[l]) < NUM_PHYS) begin
        mapped[map[l]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      map_active[l] = (l < int'(CFG.NUM_LANES)) ? map[l] : PHYS_NONE;
    end
  end

  // Repair engine

  logic [CFG.NUM_LANES-1:0] entry_changed;


  logic                     complete;
  logic [    LOGICAL_W-1:0] complete_logical;
  logic [       PHYS_W-1:0] complete_spare;
  logic                     outstanding_next;
  logic [    LOGICAL_W-1:0] outstanding_logical_next;
  logic [     NUM_PHYS-1:0] reserved_next;
  logic [     NUM_PHYS-1:0] held_next;
  logic [    LANE_ID_W-1:0] hunt_id_shared;
  logic                     event_done;
  logic                     event_refused;
  logic                     event_timeout;
  logic                     event_no_spare;
  logic                     event_dropped;



  ajr_lane_mgr_repair #(
      .CFG(CFG),
      .remap_req_t(remap_req_t),
      .remap_rsp_t(remap_rsp_t)
  ) u_repair (
      .clk(clk),
      .rst_n(rst_n),
      .repair_en(repair_en),
      .repair_timeout(repair_timeout),
      .repair_holdoff(repair_holdoff),
      .map_current(map),
      .lanes_active(lanes_active),
      .entry_changed(entry_changed),
      .mapped(mapped),
      .release_held(repair_release),
      .healthy(healthy),
      .good(good),
      .relocked_own(relocked_own),
      .failed_now(failed_now),
      .marker_lock(marker_lock),
      .marker_id(marker_id),
      .lm_req_valid(lm_req_valid),
      .lm_req_ready(lm_req_ready),
      .lm_req(lm_req),
      .lm_rsp_valid(lm_rsp_valid),
      .lm_rsp(lm_rsp),
      .complete(complete),
      .complete_logical(complete_logical),
      .complete_spare(complete_spare),
      .outstanding_next(outstanding_next),
      .outstanding_logical_next(outstanding_logical_next),
      .reserved_next(reserved_next),
      .held_next(held_next),
      .hold_failed(hold_failed),
      .outstanding(repair_outstanding),
      .pending(repair_pending),
      .request(repair_req),
      .reserved(reserved),
      .held(held),
      .hunt_restart(hunt_restart),
      .hunt_restart_next(hunt_restart_next),
      .hunt_id(hunt_id_shared),
      .hunt_id_valid(hunt_id_valid),
      .event_done(event_done),
      .event_refused(event_refused),
      .event_timeout(event_timeout),
      .event_no_spare(event_no_spare),
      .event_dropped(event_dropped)
  );

  always_comb begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      hunt_id[p] = hunt_id_shared;
    end
  end

  // Lanes that may form or keep the bonding group. The spare of an accepted
  // repair counts from the cycle after the accept, so a repair never waits
  // for another healthy lane to hold the group up, and it hands over to its
  // map entry in the cycle after completion without a gap.
  assign group_lanes = mapped | hunt_id_valid;

  always_comb begin
    map_repaired = map;
    if (complete) begin
      map_repaired[complete_logical] = complete_spare;
    end
  end

  // Commit checker

  logic                                               check_valid;
  ajr_commit_result_e                                 check_result;
  logic               [CFG.NUM_LANES-1:0][PHYS_W-1:0] check_map;
  logic               [              3:0]             check_lanes;
  logic                                               commit_accept;

  ajr_lane_mgr_commit #(
      .CFG(CFG)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .map_shadow(map_shadow),
      .lanes_shadow(lanes_shadow),
      .map_current(map_repaired),
      .blocked(reserved_next | held_next),
      .outstanding(outstanding_next),
      .outstanding_logical(outstanding_logical_next),
      .marker_lock(marker_lock),
      .marker_id(marker_id),
      .check_valid(check_valid),
      .check_result(check_result),
      .check_map(check_map),
      .check_lanes(check_lanes)
  );

  assign commit_accept = check_valid && (check_result == COMMIT_OK);
  assign map_next = commit_accept ? check_map : map_repaired;

  always_comb begin
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      entry_changed[l] = (map_next[l] != map[l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
        map[l] <= PHYS_W'(l);
      end
      lanes_active   <= 4'(CFG.NUM_LANES);
      commit_pending <= 1'b0;
      commit_result  <= COMMIT_OK;
    end else begin
      map            <= map_next;
      commit_pending <= commit;
      if (commit_accept) begin
        lanes_active <= check_lanes;
      end
      if (check_valid) begin
        commit_result <= check_result;
      end
    end
  end

  // Duplicate IDs against healthy mapped lanes

  logic [NUM_PHYS-1:0] duplicate;
  logic [NUM_PHYS-1:0] duplicate_seen;

  always_comb begin
    duplicate = '0;
    for (int x = 0; x < int'(NUM_PHYS); x++) begin
      for (int q = 0; q < int'(NUM_PHYS); q++) begin
        if (q != x && marker_lock[x] && mapped[q] && good[q] && marker_id[q] == marker_id[x]) begin
          duplicate[x] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duplicate_seen <= '0;
    end else begin
      duplicate_seen <= duplicate;
    end
  end

  // Counters and events

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_event      <= '0;
      rsp_dropped_count <= '0;
      irq_event         <= '0;
    end else begin
      repair_event <= '0;
      if (complete) begin
        repair_event[complete_spare] <= 1'b1;
      end
      if (event_dropped && rsp_dropped_count != '1) begin
        rsp_dropped_count <= rsp_dropped_count + 1'b1;
      end
      irq_event                      <= '0;
      irq_event[IRQ_COMMIT_DONE]     <= commit_accept;
      irq_event[IRQ_COMMIT_ERR]      <= check_valid && !commit_accept;
      irq_event[IRQ_REPAIR_DONE]     <= event_done;
      irq_event[IRQ_REPAIR_REFUSED]  <= event_refused;
      irq_event[IRQ_REPAIR_TIMEOUT]  <= event_timeout;
      irq_event[IRQ_REPAIR_NO_SPARE] <= event_no_spare;
      irq_event[IRQ_DUP_ID]          <= |(duplicate & ~duplicate_seen);
      irq_event[IRQ_RSP_DROPPED]     <= event_dropped;
    end
  end

`ifndef SYNTHESIS
  logic map_one_to_one;

  always_comb begin
    map_one_to_one = 1'b1;
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      if (map[l] != PHYS_NONE && 32'(map[l]) >= NUM_PHYS) begin
        map_one_to_one = 1'b0;
      end
      for (int m = l + 1; m < int'(CFG.NUM_LANES); m++) begin
        if (map[l] != PHYS_NONE && map[l] == map[m]) begin
          map_one_to_one = 1'b0;
        end
      end
    end
  end

  a_map_one_to_one :
  assert property (@(posedge clk) disable iff (!rst_n) map_one_to_one);

  a_lanes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_active != '0 && 32'(lanes_active) <= CFG.NUM_LANES);

  // A reservation only ends in the cycle that maps the spare by completion
  for (genvar p = 0; p < int'(NUM_PHYS); p++) begin : g_reserved
    a_reserved_never_mapped :
    assert property (@(posedge clk) disable iff (!rst_n) reserved_next[p] |=> !mapped[p]);
  end

  // The only unmapped lane of the group is the reserved spare
  a_group_beyond_map_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (group_lanes & ~mapped & ~reserved) == '0);

  a_completed_spare_stays_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete && !commit_accept |=> group_lanes[$past(
      complete_spare
  )]);

  // The kept failure shows only while the lane is held
  for (genvar p = 0; p < int'(NUM_PHYS); p++) begin : g_failed_kept
    a_failed_kept_while_held :
    assert property (@(posedge clk) disable iff (!rst_n) failed_kept[p] |-> $past(hold_failed[p]));
  end

  a_untouched_entries_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !check_valid && !complete |=> $stable(map));
`endif

endmodule
