// Repair engine of the lane manager.
// When a mapped lane fails we reserve the lowest eligible spare and send
// (l, p, s) to the link manager. On an accept we restart the spare's hunt for
// ID l, and once the spare has relocked with that ID and aligned we hand the
// owner the move of map[l]. A refusal ends the repair and holds off the next
// request for l, while a timeout or clearing repair enable holds both lanes
// until software releases them, or for a cleared enable until the link
// manager refuses the request. Only one repair is ever outstanding.
module ajr_lane_mgr_repair #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    parameter type remap_req_t = ajr_pkg::ajr_remap_req_t,
    parameter type remap_rsp_t = ajr_pkg::ajr_remap_rsp_t,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG)
) (
    input logic clk,
    input logic rst_n,

    input logic        repair_en,
    input logic [15:0] repair_timeout,
    input logic [15:0] repair_holdoff,
    input logic        release_held,

    // Map and lanes as the owner holds them
    input logic [CFG.NUM_LANES-1:0][ajr_pkg::PHYS_W-1:0] map_current,
    input logic [              3:0]                      lanes_active,
    input logic [CFG.NUM_LANES-1:0]                      entry_changed,
    input logic [     NUM_PHYS-1:0]                      mapped,

    input logic [NUM_PHYS-1:0]                         healthy,
    input logic [NUM_PHYS-1:0]                         good,
    input logic [NUM_PHYS-1:0]                         relocked_own,
    input logic [NUM_PHYS-1:0]                         failed_now,
    input logic [NUM_PHYS-1:0]                         marker_lock,
    input logic [NUM_PHYS-1:0][ajr_pkg::LANE_ID_W-1:0] marker_id,

    // Link manager
    output logic       lm_req_valid,
    input  logic       lm_req_ready,
    output remap_req_t lm_req,
    input  logic       lm_rsp_valid,
    input  remap_rsp_t lm_rsp,

    // Step taken this cycle, for the owner and the commit checker
    output logic                                complete,
    output logic       [ajr_pkg::LOGICAL_W-1:0] complete_logical,
    output logic       [   ajr_pkg::PHYS_W-1:0] complete_spare,
    output logic                                outstanding_next,
    output logic       [ajr_pkg::LOGICAL_W-1:0] outstanding_logical_next,
    output logic       [          NUM_PHYS-1:0] reserved_next,
    output logic       [          NUM_PHYS-1:0] held_next,
    output logic       [          NUM_PHYS-1:0] hold_failed,               // Status
    output logic                                outstanding,
    output logic                                pending,
    output remap_req_t                          request,
    output logic       [          NUM_PHYS-1:0] reserved,
    output logic       [          NUM_PHYS-1:0] held,
    output logic       [          NUM_PHYS-1:0] hunt_restart,
    output logic       [          NUM_PHYS-1:0] hunt_restart_next,
    output logic       [ajr_pkg::LANE_ID_W-1:0] hunt_id,
    output logic       [          NUM_PHYS-1:0] hunt_id_valid,

    // Events
    output logic event_done,
    output logic event_refused,
    output logic event_timeout,
    output logic event_no_spare,
    output logic event_dropped
);

  import ajr_pkg::*;

  // Lane vectors padded to every index value, so no dynamic read passes the end
  localparam int unsigned SLOTS = 1 << PHYS_W;

  logic [SLOTS-1:0] relocked_own_all;
  logic [SLOTS-1:0] failed_now_all;
  logic [SLOTS-1:0] good_all;
  logic [SLOTS-1:0] marker_lock_all;
  logic [SLOTS-1:0][LANE_ID_W-1:0] marker_id_all;

  always_comb begin
    relocked_own_all = SLOTS'(relocked_own);
    failed_now_all = SLOTS'(failed_now);
    good_all = SLOTS'(good);
    marker_lock_all = SLOTS'(marker_lock);
    marker_id_all = '0;
    marker_id_all[NUM_PHYS-1:0] = marker_id;
  end

  typedef enum logic [1:0] {
    REPAIR_IDLE      = 2'd0,
    REPAIR_REQUEST   = 2'd1,
    REPAIR_RESPONSE  = 2'd2,
    REPAIR_WAIT_LOCK = 2'd3
  } repair_state_e;

  repair_state_e                     state;
  logic          [    LOGICAL_W-1:0] logical;
  logic          [       PHYS_W-1:0] failed_phys;
  logic          [       PHYS_W-1:0] spare_phys;
  logic          [             15:0] timer;
  logic                              fresh;
  logic                              tag;

  // Logical lanes that need a repair, which is when their physical lane is
  // failed. A failure stays held until the lane has relocked with ID l,
  // because a recovery with another ID still leaves l without its words.
  // Alignment cannot be asked for here, because the deskew unit only joins a
  // lane that is no longer failed.
  // A soft reset puts the health monitor back into acquisition, which clears
  // the failure. The kept need survives it, because the owner never counts a
  // lane in soft reset as relocked.

  logic          [CFG.NUM_LANES-1:0] need_lanes;
  logic          [CFG.NUM_LANES-1:0] keep;
  logic          [CFG.NUM_LANES-1:0] keep_now;
  logic          [     NUM_PHYS-1:0] keep_hold;
  logic          [CFG.NUM_LANES-1:0] holdoff_lanes;
  logic          [             15:0] holdoff_timer;
  logic                              holdoff_active;

  assign holdoff_active = holdoff_timer > 16'd1;

  always_comb begin
    keep_hold = '0;
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      logic entry_valid;
      logic back;
      entry_valid = 32'(l) < 32'(lanes_active) && 32'(map_current[l]) < NUM_PHYS;
      back = relocked_own_all[map_current[l]] && marker_id_all[map_current[l]] == LANE_ID_W'(l);
      need_lanes[l] = entry_valid && (failed_now_all[map_current[l]] || (keep[l] && !back)) &&
                      !(holdoff_active && holdoff_lanes[l]);
      keep_now[l] = entry_valid && (keep[l] || failed_now_all[map_current[l]]) && !back;
      if (keep_now[l]) begin
        keep_hold[map_current[l]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep <= '0;
    end else begin
      keep <= keep_now & ~entry_changed;
    end
  end

  // Lowest logical lane first

  logic                 need;
  logic [LOGICAL_W-1:0] need_logical;
  logic [   PHYS_W-1:0] need_phys;

  always_comb begin
    need = 1'b0;
    need_logical = '0;
    need_phys = '0;
    for (int l = int'(CFG.NUM_LANES) - 1; l >= 0; l--) begin
      if (need_lanes[l]) begin
        need = 1'b1;
        need_logical = LOGICAL_W'(l);
        need_phys = map_current[l];
      end
    end
  end

  // Eligible spare, lowest physical lane first

  logic [NUM_PHYS-1:0] eligible;
  logic                spare_found;
  logic [  PHYS_W-1:0] spare_pick;

  assign eligible = ~mapped & healthy;
  always_comb begin
    spare_found = 1'b0;
    spare_pick  = '0;
    for (int p = NUM_PHYS - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        spare_found = 1'b1;
        spare_pick  = PHYS_W'(p);
      end
    end
  end

  // Step of this cycle

  logic start;
  logic response_match;
  logic take_accept;
  logic take_refuse;
  logic expired;
  logic cancelled;
  logic ended_held;
  logic cancel_open;
  logic late_refuse;
  logic relocked;
  logic duplicate_blocks;

  // After a timeout the link manager may still act on the old request, so
  // nothing new is raised until software has released both lanes
  assign start = repair_en && (state == REPAIR_IDLE) && !lm_req_valid && (held == '0) && need &&
                 spare_found;

  // The tag tells a retry of the same (l, p, s) from a repeated answer to the
  // request before it
  assign response_match = lm_rsp_valid && (state == REPAIR_RESPONSE) && (lm_rsp.tag == tag) &&
                          (lm_rsp.logical == logical) && (lm_rsp.failed_phys == failed_phys) &&
                          (lm_rsp.spare_phys == spare_phys);
  assign take_accept = response_match && lm_rsp.accept;
  assign take_refuse = response_match && !lm_rsp.accept;

  // Another healthy mapped lane already showing ID l holds the move back
  always_comb begin
    duplicate_blocks = 1'b0;
    for (int q = 0; q < int'(NUM_PHYS); q++) begin
      if (PHYS_W'(q) != spare_phys && PHYS_W'(q) != failed_phys && mapped[q] && good[q] &&
          marker_id[q] == LANE_ID_W'(logical)) begin
        duplicate_blocks = 1'b1;
      end
    end
  end

  assign relocked = (state == REPAIR_WAIT_LOCK) && fresh && good_all[spare_phys] &&
                    (marker_id_all[spare_phys] == LANE_ID_W'(logical)) && !duplicate_blocks;

  assign expired = (state != REPAIR_IDLE) && !response_match && !relocked &&
                   ({1'b0, timer} + 17'd1 >= {1'b0, repair_timeout});

  // Clearing repair enable ends the repair as a timeout does, because the
  // link manager may still take and accept the request
  assign cancelled = (state != REPAIR_IDLE) && !response_match && !relocked && !expired &&
                     !repair_en;
  assign ended_held = expired || cancelled;

  // The link manager answers a request once, so its refusal of a cancelled
  // request leaves nothing in flight that names the two held lanes. The
  // request fields stay in their registers, because no new request can start
  // while lanes are held.
  assign late_refuse = lm_rsp_valid && (state == REPAIR_IDLE) && cancel_open &&
                       (lm_rsp.tag == tag) && (lm_rsp.logical == logical) &&
                       (lm_rsp.failed_phys == failed_phys) &&
                       (lm_rsp.spare_phys == spare_phys) && !lm_rsp.accept;

  assign complete = relocked;
  assign complete_logical = logical;
  assign complete_spare = spare_phys;

  always_comb begin
    outstanding_next = (state != REPAIR_IDLE);
    outstanding_logical_next = logical;
    if (start) begin
      outstanding_next = 1'b1;
      outstanding_logical_next = need_logical;
    end else if (take_refuse || ended_held || relocked) begin
      outstanding_next = 1'b0;
    end
  end

  always_comb begin
    held_next = release_held ? '0 : held;
    if (late_refuse) begin
      held_next[spare_phys]  = 1'b0;
      held_next[failed_phys] = 1'b0;
    end
    if (ended_held) begin
      held_next[spare_phys]  = 1'b1;
      held_next[failed_phys] = 1'b1;
    end
  end

  // The failed lane of a repair keeps its failure until the repair ends (and
  // a held lane until its release), so it can never turn good while the
  // partner may still stop sending on it
  // A released lane keeps its hold until its restarted hunt has dropped the
  // old lock, because the partner may have changed it while it was held
  logic [NUM_PHYS-1:0] relock_wait;
  logic [NUM_PHYS-1:0] relock_wait_next;

  assign relock_wait_next = (relock_wait & marker_lock) | (release_held ? held : '0);

  always_comb begin
    hold_failed = held_next | relock_wait_next | keep_hold;
    if (outstanding_next) begin
      hold_failed[start?need_phys : failed_phys] = 1'b1;
    end
    // The old lane stays failed through the completion cycle, where a stale
    // commit could otherwise map it back while its hold drops
    if (relocked) begin
      hold_failed[failed_phys] = 1'b1;
    end
  end

  always_comb begin
    reserved_next = '0;
    if (outstanding_next) begin
      reserved_next[start?spare_pick : spare_phys] = 1'b1;
    end
  end

  // State

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= REPAIR_IDLE;
      logical       <= '0;
      failed_phys   <= '0;
      spare_phys    <= '0;
      timer         <= '0;
      fresh         <= 1'b0;
      tag           <= 1'b0;
      holdoff_lanes <= '0;
      holdoff_timer <= '0;
      cancel_open   <= 1'b0;
    end else begin
      if (cancelled) begin
        cancel_open <= 1'b1;
      end else if (late_refuse || release_held || start) begin
        cancel_open <= 1'b0;
      end

      if (take_refuse || late_refuse) begin
        holdoff_lanes[logical] <= 1'b1;
        holdoff_timer <= repair_holdoff;
      end else if (holdoff_active) begin
        holdoff_timer <= holdoff_timer - 16'd1;
      end else begin
        holdoff_lanes <= '0;
      end

      if (state != REPAIR_IDLE) begin
        timer <= timer + 16'd1;
      end
      if (state == REPAIR_WAIT_LOCK && !marker_lock_all[spare_phys]) begin
        fresh <= 1'b1;
      end

      case (state)
        REPAIR_IDLE: begin
          if (start) begin
            state       <= REPAIR_REQUEST;
            logical     <= need_logical;
            failed_phys <= need_phys;
            spare_phys  <= spare_pick;
            timer       <= '0;
            tag         <= !tag;
          end
        end
        REPAIR_REQUEST: begin
          if (ended_held) begin
            state <= REPAIR_IDLE;
          end else if (lm_req_ready) begin
            state <= REPAIR_RESPONSE;
          end
        end
        REPAIR_RESPONSE: begin
          if (take_accept) begin
            state <= REPAIR_WAIT_LOCK;
            fresh <= 1'b0;
          end else if (take_refuse || ended_held) begin
            state <= REPAIR_IDLE;
          end
        end
        REPAIR_WAIT_LOCK: begin
          if (relocked || ended_held) begin
            state <= REPAIR_IDLE;
          end
        end
        default: state <= REPAIR_IDLE;
      endcase
    end
  end

  // Request port, which keeps its request until taken even after a timeout

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_req_valid <= 1'b0;
      lm_req       <= '0;
    end else if (start) begin
      lm_req_valid       <= 1'b1;
      lm_req.tag         <= !tag;
      lm_req.logical     <= need_logical;
      lm_req.failed_phys <= need_phys;
      lm_req.spare_phys  <= spare_pick;
    end else if (lm_req_ready) begin
      lm_req_valid <= 1'b0;
    end
  end

  // Status and hunt control

  always_comb begin
    hunt_restart_next = release_held ? held : '0;
    if (take_accept) begin
      hunt_restart_next[spare_phys] = 1'b1;
    end
    // The partner may stop sending l on the old lane, so its lock is not trusted any longer
    if (relocked) begin
      hunt_restart_next[failed_phys] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding   <= 1'b0;
      pending       <= 1'b0;
      reserved      <= '0;
      held          <= '0;
      relock_wait   <= '0;
      hunt_restart  <= '0;
      hunt_id       <= '0;
      hunt_id_valid <= '0;
    end else begin
      outstanding  <= outstanding_next;
      pending      <= repair_en && need && (state == REPAIR_IDLE) && (held == '0) && !spare_found;
      reserved     <= reserved_next;
      held         <= held_next;
      relock_wait  <= relock_wait_next;
      hunt_restart <= hunt_restart_next;
      if (take_accept) begin
        hunt_id <= LANE_ID_W'(logical);
      end
      hunt_id_valid <= '0;
      if (take_accept || (state == REPAIR_WAIT_LOCK && !relocked && !ended_held)) begin
        hunt_id_valid[spare_phys] <= 1'b1;
      end
    end
  end

  assign request.tag = tag;
  assign request.logical = logical;
  assign request.failed_phys = failed_phys;
  assign request.spare_phys = spare_phys;

  // Events, registered by the owner

  assign event_done = relocked;
  assign event_refused = take_refuse || late_refuse;
  assign event_timeout = expired;
  assign event_no_spare = repair_en && need && (state == REPAIR_IDLE) && (held == '0) &&
                          !spare_found && !pending;
  assign event_dropped = lm_rsp_valid && !response_match && !late_refuse;

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_req_valid && !lm_req_ready |=> lm_req_valid && $stable(
      lm_req
  ));

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(reserved));

  a_reserved_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) (reserved & mapped) == '0);

  a_spare_was_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> eligible[spare_pick]);

  a_hunt_only_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      hunt_id_valid != '0 |-> hunt_id_valid == reserved);
`endif

endmodule
