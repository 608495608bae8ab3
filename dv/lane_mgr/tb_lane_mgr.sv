// Lane manager testbench: a cycle model of the manager, lanes with marker
// lock, a partner and a link manager, with directed repair and commit cases
// and random runs
module tb_lane_mgr #(
    parameter int unsigned SEED = 1,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned RANDOM_BEATS = 200000,
    parameter bit DIRECTED = 1'b1
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(NUM_LANES, 160, 12);
  localparam int NUM_PHYS = NUM_LANES + 1;
  localparam int NONE = -1;
  localparam longint unsigned WATCHDOG = 64'(RANDOM_BEATS) + 200_000;

  // Design

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0][PHYS_W-1:0] map_shadow = '1;
  logic [3:0] lanes_shadow = '0;
  logic commit = 1'b0;
  logic repair_en = 1'b1;
  logic [15:0] repair_timeout = 16'd2000;
  logic [15:0] repair_holdoff = 16'd0;
  logic repair_release = 1'b0;
  ajr_lane_status_t [NUM_PHYS-1:0] lane_status = '0;
  logic [NUM_PHYS-1:0] lane_reset = '0;

  logic [7:0][PHYS_W-1:0] map_active;
  logic [3:0] lanes_active;
  logic commit_pending;
  ajr_commit_result_e commit_result;
  logic [NUM_PHYS-1:0] mapped;
  logic [NUM_PHYS-1:0] group_lanes;
  logic repair_outstanding;
  logic repair_pending;
  ajr_remap_req_t repair_req;
  logic [NUM_PHYS-1:0] reserved;
  logic [NUM_PHYS-1:0] held;
  logic [NUM_PHYS-1:0] hold_failed;
  logic [NUM_PHYS-1:0] hunt_restart;
  logic [NUM_PHYS-1:0] hunt_restart_next;
  logic [NUM_PHYS-1:0][LANE_ID_W-1:0] hunt_id;
  logic [NUM_PHYS-1:0] hunt_id_valid;
  logic [NUM_PHYS-1:0] repair_event;
  logic [CNT_W-1:0] rsp_dropped_count;
  logic [NUM_IRQ-1:0] irq_event;
  ajr_lane_status_t [NUM_PHYS-1:0] lm_status;
  logic lm_req_valid;
  logic lm_req_ready = 1'b0;
  ajr_remap_req_t lm_req;
  logic lm_rsp_valid = 1'b0;
  logic lm_rsp_ready;
  ajr_remap_rsp_t lm_rsp = '0;

  ajr_lane_mgr #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .map_shadow(map_shadow),
      .lanes_shadow(lanes_shadow),
      .commit(commit),
      .repair_en(repair_en),
      .repair_timeout(repair_timeout),
      .repair_holdoff(repair_holdoff),
      .repair_release(repair_release),
      .lane_status(lane_status),
      .lane_reset(lane_reset),
      .map_active(map_active),
      .lanes_active(lanes_active),
      .commit_pending(commit_pending),
      .commit_result(commit_result),
      .mapped(mapped),
      .group_lanes(group_lanes),
      .repair_outstanding(repair_outstanding),
      .repair_pending(repair_pending),
      .repair_req(repair_req),
      .reserved(reserved),
      .held(held),
      .hold_failed(hold_failed),
      .hunt_restart(hunt_restart),
      .hunt_restart_next(hunt_restart_next),
      .hunt_id(hunt_id),
      .hunt_id_valid(hunt_id_valid),
      .repair_event(repair_event),
      .rsp_dropped_count(rsp_dropped_count),
      .irq_event(irq_event),
      .lm_status(lm_status),
      .lm_req_valid(lm_req_valid),
      .lm_req_ready(lm_req_ready),
      .lm_req(lm_req),
      .lm_rsp_valid(lm_rsp_valid),
      .lm_rsp_ready(lm_rsp_ready),
      .lm_rsp(lm_rsp)
  );

  always #5 clk = ~clk;

  // Random source

  int unsigned rng = SEED * 32'h9E37_79B9 + 32'h5EED_0001;
  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction
  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % int'(high - low + 1));
  endfunction
  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  int errors = 0;
  longint unsigned cycle = 0;
  bit passed = 0;

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  final begin
    if (!passed) $display("TEST FAILED");
  end

  // ---------------------------------------------------------------------
  // Lanes and the partner
  //
  // A lane marker-locks LOCK_BEATS after it sees markers that its hunt
  // accepts, and aligns ALIGN_BEATS later. When the partner changes what a
  // locked lane carries, the old lock lingers for STALE_BEATS (the time to
  // the next marker), which is the window in which a stale ID could leak.
  // ---------------------------------------------------------------------

  int lock_beats = 40;
  int align_beats = 10;
  int stale_beats = 12;

  bit sd[NUM_PHYS];
  bit cdr[NUM_PHYS];
  bit fail_flag[NUM_PHYS];
  bit heal[NUM_PHYS];
  bit in_reset[NUM_PHYS];
  int carries[NUM_PHYS];
  bit locked[NUM_PHYS];
  int lock_id[NUM_PHYS];
  bit aligned[NUM_PHYS];
  int lock_timer[NUM_PHYS];
  int align_timer[NUM_PHYS];
  int stale_timer[NUM_PHYS];
  int changed_at[NUM_PHYS];

  // Lanes whose content the test changes against the protocol on purpose
  bit rogue[NUM_PHYS];

  function automatic void drop_lock(int p);
    locked[p] = 0;
    aligned[p] = 0;
    lock_timer[p] = 0;
    align_timer[p] = 0;
    stale_timer[p] = 0;
  endfunction

  function automatic void partner_send(int p, int logical);
    if (carries[p] != logical) changed_at[p] = int'(cycle);
    carries[p] = logical;
  endfunction

  function automatic void world_init();
    for (int p = 0; p < NUM_PHYS; p++) begin
      sd[p] = 1;
      cdr[p] = 1;
      fail_flag[p] = 0;
      heal[p] = 0;
      in_reset[p] = 0;
      carries[p] = (p < int'(NUM_LANES)) ? p : NONE;
      locked[p] = (p < int'(NUM_LANES));
      lock_id[p] = p;
      aligned[p] = locked[p];
      lock_timer[p] = 0;
      align_timer[p] = 0;
      stale_timer[p] = 0;
      changed_at[p] = -1000000;
      rogue[p] = 0;
    end
  endfunction

  function automatic bit world_healthy(int p);
    return sd[p] && cdr[p] && !fail_flag[p] && !in_reset[p];
  endfunction

  // Marker lock, evaluated at each edge with the hunt inputs of that cycle
  function automatic void world_step();
    // The health monitor clears a failure only when the manager does not hold it
    for (int p = 0; p < NUM_PHYS; p++) begin
      if (heal[p] && !seen_hold[p]) begin
        fail_flag[p] = 0;
        heal[p] = 0;
      end
      // A soft reset takes the health monitor back to acquisition, held or not
      if (in_reset[p]) fail_flag[p] = 0;
    end
    for (int p = 0; p < NUM_PHYS; p++) begin
      bit accept;
      if (seen_hunt_restart[p] || !sd[p] || !cdr[p] || in_reset[p]) begin
        drop_lock(p);
        continue;
      end
      accept = carries[p] != NONE && (!seen_hunt_valid[p] || int'(seen_hunt_id[p]) == carries[p]);
      if (locked[p]) begin
        if (carries[p] != lock_id[p] || !accept) begin
          stale_timer[p]++;
          if (stale_timer[p] >= stale_beats) drop_lock(p);
        end else begin
          stale_timer[p] = 0;
        end
        // The deskew unit joins a lane only on a good marker
        if (locked[p] && !aligned[p] && !fail_flag[p]) begin
          align_timer[p]++;
          if (align_timer[p] >= align_beats) aligned[p] = 1;
        end
      end else if (accept) begin
        lock_timer[p]++;
        if (lock_timer[p] >= lock_beats) begin
          locked[p] = 1;
          lock_id[p] = carries[p];
          align_timer[p] = 0;
        end
      end else begin
        lock_timer[p] = 0;
      end
    end
  endfunction

  function automatic void world_drive();
    for (int p = 0; p < NUM_PHYS; p++) begin
      lane_status[p].signal_detect = sd[p];
      lane_status[p].cdr_lock = cdr[p];
      lane_status[p].marker_lock = locked[p];
      lane_status[p].marker_id = locked[p] ? LANE_ID_W'(lock_id[p]) : '0;
      lane_status[p].aligned = aligned[p];
      lane_status[p].failed = fail_flag[p];
      lane_status[p].master = (p == 0);
      lane_reset[p] = in_reset[p];
    end
  endfunction

  // ---------------------------------------------------------------------
  // Link manager
  // ---------------------------------------------------------------------

  typedef enum int {
    LM_ACCEPT,
    LM_REFUSE,
    LM_SILENT,
    LM_RANDOM
  } lm_mode_e;

  typedef struct {
    ajr_remap_req_t req;
    longint unsigned due;
    bit accept;
    bit silent;
    bit repeat_it;
  } lm_item_t;

  lm_mode_e lm_mode = LM_ACCEPT;
  int lm_ready_percent = 100;
  int lm_delay_min = 2;
  int lm_delay_max = 6;
  int lm_keep_old_percent = 0;
  int lm_repeat_percent = 0;
  lm_item_t lm_inbox[$];
  bit lm_partner_moves = 1;
  ajr_remap_rsp_t lm_extra[$];

  // Partner effect of an accept: l goes out on s
  function automatic void lm_apply(ajr_remap_req_t req, bit keep_old);
    partner_send(int'(req.spare_phys), int'(req.logical));
    if (!keep_old) partner_send(int'(req.failed_phys), NONE);
  endfunction

  function automatic void lm_take(ajr_remap_req_t req);
    lm_item_t item;
    item.req = req;
    item.due = cycle + longint'(rand_range(lm_delay_min, lm_delay_max));
    case (lm_mode)
      LM_ACCEPT: begin
        item.accept = 1;
        item.silent = 0;
      end
      LM_REFUSE: begin
        item.accept = 0;
        item.silent = 0;
      end
      LM_SILENT: begin
        item.accept = 0;
        item.silent = 1;
      end
      default: begin
        item.accept = chance(70);
        item.silent = chance(10);
      end
    endcase
    item.repeat_it = chance(lm_repeat_percent);
    lm_inbox.push_back(item);
  endfunction

  // Drive this cycle's response, if any
  function automatic void lm_drive();
    lm_rsp_valid = 0;
    lm_rsp = '0;
    lm_req_ready = chance(lm_ready_percent);
    if (lm_extra.size() > 0) begin
      lm_rsp_valid = 1;
      lm_rsp = lm_extra.pop_front();
      return;
    end
    if (lm_inbox.size() > 0 && lm_inbox[0].due <= cycle) begin
      lm_item_t item;
      item = lm_inbox.pop_front();
      if (item.silent) return;
      lm_rsp_valid = 1;
      lm_rsp.accept = item.accept;
      lm_rsp.tag = item.req.tag;
      lm_rsp.logical = item.req.logical;
      lm_rsp.failed_phys = item.req.failed_phys;
      lm_rsp.spare_phys = item.req.spare_phys;
      if (item.accept && lm_partner_moves) lm_apply(item.req, chance(lm_keep_old_percent));
      if (item.repeat_it) lm_extra.push_back(lm_rsp);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Cycle model of the lane manager
  //
  // The model holds the manager's registers for the current cycle. At each
  // edge it takes the cycle's inputs and forms the next registers from the
  // rules of the lane-management chapter: status is acted on one cycle after
  // it is presented, a commit is checked in the cycle after its request, and
  // the repair engine steps before the commit check in every cycle.
  // ---------------------------------------------------------------------

  typedef enum int {
    R_IDLE,
    R_REQUEST,
    R_RESPONSE,
    R_WAIT_LOCK
  } repair_state_e;

  typedef struct {
    bit sd;
    bit cdr;
    bit lock;
    int id;
    bit aligned;
    bit failed;
    bit reset;
  } lane_view_t;

  // Registers
  int m_map[NUM_LANES];
  int m_count;
  lane_view_t m_view[NUM_PHYS];
  bit m_failed_kept[NUM_PHYS];
  repair_state_e m_state;
  int m_l;
  bit m_tag;
  int m_p;
  int m_s;
  int m_timer;
  bit m_fresh;
  bit m_req_valid;
  int m_req_l;
  int m_req_p;
  int m_req_s;
  bit m_cap_valid;
  int m_cap_map[NUM_LANES];
  int m_cap_count;
  ajr_commit_result_e m_result;
  bit m_commit_pending;
  bit m_pending;
  bit m_outstanding;
  bit m_reserved[NUM_PHYS];
  bit m_held[NUM_PHYS];
  bit m_relock[NUM_PHYS];
  bit m_kept[NUM_LANES];
  bit m_dup_seen[NUM_PHYS];
  bit m_hunt_restart[NUM_PHYS];
  int m_hunt_id;
  bit m_hunt_valid[NUM_PHYS];
  bit m_repair_event[NUM_PHYS];
  bit m_irq[NUM_IRQ];
  int m_dropped;
  bit m_rsp_ready;
  bit m_holdoff_lanes[NUM_LANES];
  int m_holdoff_timer;
  bit m_cancel_open;

  function automatic void model_reset();
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      m_map[l] = l;
      m_kept[l] = 0;
      m_holdoff_lanes[l] = 0;
    end
    m_holdoff_timer = 0;
    m_cancel_open = 0;
    m_count = NUM_LANES;
    for (int p = 0; p < NUM_PHYS; p++) begin
      m_view[p] = '{0, 0, 0, 0, 0, 0, 1};
      m_failed_kept[p] = 0;
      m_reserved[p] = 0;
      m_held[p] = 0;
      m_relock[p] = 0;
      m_dup_seen[p] = 0;
      m_hunt_restart[p] = 0;
      m_hunt_valid[p] = 0;
      m_repair_event[p] = 0;
    end
    m_state = R_IDLE;
    m_l = 0;
    m_tag = 0;
    m_p = 0;
    m_s = 0;
    m_timer = 0;
    m_fresh = 0;
    m_req_valid = 0;
    m_req_l = 0;
    m_req_p = 0;
    m_req_s = 0;
    m_cap_valid = 0;
    m_result = COMMIT_OK;
    m_commit_pending = 0;
    m_pending = 0;
    m_outstanding = 0;
    m_hunt_id = 0;
    for (int i = 0; i < int'(NUM_IRQ); i++) m_irq[i] = 0;
    m_dropped   = 0;
    m_rsp_ready = 0;
  endfunction

  function automatic bit v_healthy(int p);
    return m_view[p].sd && m_view[p].cdr && !m_view[p].failed && !m_view[p].reset;
  endfunction

  function automatic bit v_good(int p);
    return v_healthy(p) && m_view[p].lock && m_view[p].aligned;
  endfunction

  function automatic bit m_mapped(int p);
    for (int l = 0; l < int'(NUM_LANES); l++) if (m_map[l] == p) return 1;
    return 0;
  endfunction

  function automatic int entry(int value);
    return (value == 15) ? NONE : value;
  endfunction

  // Cases of the simultaneous-events table that the run has met
  int met_commit_completion = 0;
  int met_commit_request = 0;
  int met_response_failure = 0;
  int met_response_timeout = 0;

  function automatic void model_step();  // Inputs of this cycle
    bit need;
    bit need_lane[NUM_LANES];
    bit keep_now[NUM_LANES];
    bit keep_hold[NUM_PHYS];
    int need_l;
    int need_p;
    int spare;
    bit start;
    bit match;
    bit take_accept;
    bit take_refuse;
    bit expired;
    bit cancelled;
    bit ended_held;
    bit late_refuse;
    bit relocked;
    bit blocker;
    bit out_next;
    int out_l_next;
    bit reserved_next[NUM_PHYS];
    bit held_next[NUM_PHYS];
    bit any_held;
    int map_repaired[NUM_LANES];
    ajr_commit_result_e check;
    bit accept_commit;
    bit dup_now[NUM_PHYS];
    bit any_new_dup;
    lane_view_t presented[NUM_PHYS];
    bit next_hunt_restart[NUM_PHYS];
    bit next_hunt_valid[NUM_PHYS];

    for (int p = 0; p < NUM_PHYS; p++) begin
      presented[p].sd = lane_status[p].signal_detect;
      presented[p].cdr = lane_status[p].cdr_lock;
      presented[p].lock = lane_status[p].marker_lock;
      presented[p].id = int'(lane_status[p].marker_id);
      presented[p].aligned = lane_status[p].aligned && lane_status[p].marker_lock;
      presented[p].failed = lane_status[p].failed;
      presented[p].reset = lane_reset[p];
    end

    // Logical lanes that need a repair. A failure is held until the lane
    // has relocked with its own ID, also through a soft reset, and a refused
    // lane waits out its hold-off.
    for (int p = 0; p < NUM_PHYS; p++) keep_hold[p] = 0;
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      int p;
      bit back;
      p = m_map[l];
      need_lane[l] = 0;
      keep_now[l] = 0;
      if (l < m_count && p != NONE && p < NUM_PHYS) begin
        back = m_view[p].sd && m_view[p].cdr && !m_view[p].reset && !presented[p].reset &&
            m_view[p].lock && m_view[p].id == l;
        need_lane[l] = (presented[p].failed || (m_kept[l] && !back)) &&
            !(m_holdoff_timer > 1 && m_holdoff_lanes[l]);
        keep_now[l] = (m_kept[l] || presented[p].failed) && !back;
        if (keep_now[l]) keep_hold[p] = 1;
      end
    end
    need   = 0;
    need_l = 0;
    need_p = 0;
    for (int l = int'(NUM_LANES) - 1; l >= 0; l--) begin
      if (need_lane[l]) begin
        need   = 1;
        need_l = l;
        need_p = m_map[l];
      end
    end

    // Lowest eligible spare
    spare = NONE;
    for (int p = NUM_PHYS - 1; p >= 0; p--) begin
      if (!m_mapped(p) && v_healthy(p)) spare = p;
    end

    any_held = 0;
    for (int p = 0; p < NUM_PHYS; p++) if (m_held[p]) any_held = 1;
    start = repair_en && m_state == R_IDLE && !m_req_valid && !any_held && need && spare != NONE;
    match = lm_rsp_valid && m_state == R_RESPONSE && lm_rsp.tag == m_tag &&
        int'(lm_rsp.logical) == m_l &&
        int'(lm_rsp.failed_phys) == m_p && int'(lm_rsp.spare_phys) == m_s;
    take_accept = match && lm_rsp.accept;
    take_refuse = match && !lm_rsp.accept;

    blocker = 0;
    for (int q = 0; q < NUM_PHYS; q++) begin
      if (q != m_s && q != m_p && m_mapped(q) && v_good(q) && m_view[q].id == m_l) blocker = 1;
    end
    relocked = m_state == R_WAIT_LOCK && m_fresh && v_good(m_s) && m_view[m_s].id == m_l &&
        !blocker;
    expired = m_state != R_IDLE && !match && !relocked && (m_timer + 1 >= int'(repair_timeout));
    cancelled = m_state != R_IDLE && !match && !relocked && !expired && !repair_en;
    ended_held = expired || cancelled;
    late_refuse = lm_rsp_valid && m_state == R_IDLE && m_cancel_open && lm_rsp.tag == m_tag &&
        int'(lm_rsp.logical) == m_l && int'(lm_rsp.failed_phys) == m_p &&
        int'(lm_rsp.spare_phys) == m_s && !lm_rsp.accept;

    out_next = m_state != R_IDLE;
    out_l_next = m_l;
    if (start) begin
      out_next   = 1;
      out_l_next = need_l;
    end else if (take_refuse || ended_held || relocked) begin
      out_next = 0;
    end
    for (int p = 0; p < NUM_PHYS; p++) begin
      reserved_next[p] = out_next && (p == (start ? spare : m_s));
      held_next[p] = !repair_release && m_held[p];
      if (late_refuse && (p == m_s || p == m_p)) held_next[p] = 0;
      if (ended_held && (p == m_s || p == m_p)) held_next[p] = 1;
    end

    for (int l = 0; l < int'(NUM_LANES); l++) map_repaired[l] = m_map[l];
    if (relocked) map_repaired[m_l] = m_s;

    // Commit check, against the state this cycle leaves
    check = COMMIT_OK;
    if (m_cap_valid) begin
      bit missing;
      bit clash;
      bit reserved_hit;
      bit dup;
      missing = 0;
      clash = 0;
      reserved_hit = 0;
      dup = 0;
      for (int l = 0; l < int'(NUM_LANES); l++) begin
        int a;
        a = m_cap_map[l];
        if (a != NONE && a >= NUM_PHYS) missing = 1;
        for (int m = l + 1; m < int'(NUM_LANES); m++) if (a != NONE && a == m_cap_map[m]) clash = 1;
        if (a != NONE && a < NUM_PHYS && a != map_repaired[l] && (reserved_next[a] || held_next[a]))
          reserved_hit = 1;
        if (out_next && out_l_next == l && a != map_repaired[l]) reserved_hit = 1;
        for (int m = l + 1; m < int'(NUM_LANES); m++) begin
          int b;
          b = m_cap_map[m];
          if (a != NONE && b != NONE && a < NUM_PHYS && b < NUM_PHYS && a != b &&
              m_view[a].lock && m_view[b].lock && m_view[a].id == m_view[b].id)
            dup = 1;
        end
      end
      if (missing) check = COMMIT_MISSING_LANE;
      else if (clash) check = COMMIT_NOT_ONE2ONE;
      else if (reserved_hit) check = COMMIT_RESERVED;
      else if (dup) check = COMMIT_DUP_ID;
      else if (m_cap_count == 0 || m_cap_count > int'(NUM_LANES)) check = COMMIT_BAD_COUNT;
    end
    accept_commit = m_cap_valid && check == COMMIT_OK;
    if (m_cap_valid && relocked) met_commit_completion++;
    if (m_cap_valid && start) met_commit_request++;
    if (match && need && m_state != R_IDLE) met_response_failure++;
    if (lm_rsp_valid && m_state == R_RESPONSE && m_timer + 1 >= int'(repair_timeout))
      met_response_timeout++;  // Duplicate IDs against healthy mapped lanes
    any_new_dup = 0;
    for (int x = 0; x < NUM_PHYS; x++) begin
      dup_now[x] = 0;
      for (int q = 0; q < NUM_PHYS; q++) begin
        if (q != x && m_view[x].lock && m_mapped(q) && v_good(q) && m_view[q].id == m_view[x].id)
          dup_now[x] = 1;
      end
      if (dup_now[x] && !m_dup_seen[x]) any_new_dup = 1;
    end

    // Registers of the next cycle
    for (int i = 0; i < int'(NUM_IRQ); i++) m_irq[i] = 0;
    m_irq[IRQ_COMMIT_DONE] = accept_commit;
    m_irq[IRQ_COMMIT_ERR] = m_cap_valid && !accept_commit;
    m_irq[IRQ_REPAIR_DONE] = relocked;
    m_irq[IRQ_REPAIR_REFUSED] = take_refuse || late_refuse;
    m_irq[IRQ_REPAIR_TIMEOUT] = expired;
    m_irq[IRQ_REPAIR_NO_SPARE] = repair_en && need && m_state == R_IDLE && !any_held && spare == NONE && !m_pending;
    m_irq[IRQ_DUP_ID] = any_new_dup;
    m_irq[IRQ_RSP_DROPPED] = lm_rsp_valid && !match && !late_refuse;
    if (lm_rsp_valid && !match && !late_refuse && m_dropped < 65535) m_dropped++;

    for (int p = 0; p < NUM_PHYS; p++) begin
      next_hunt_restart[p] = repair_release && m_held[p];
      next_hunt_valid[p] = 0;
      m_repair_event[p] = relocked && p == m_s;
    end
    if (take_accept) begin
      next_hunt_restart[m_s] = 1;
      m_hunt_id = m_l;
    end
    if (relocked) next_hunt_restart[m_p] = 1;
    if (take_accept || (m_state == R_WAIT_LOCK && !relocked && !ended_held))
      next_hunt_valid[m_s] = 1;
    m_hunt_restart = next_hunt_restart;
    m_hunt_valid = next_hunt_valid;

    m_pending = repair_en && need && m_state == R_IDLE && !any_held && spare == NONE;
    m_outstanding = out_next;
    for (int p = 0; p < NUM_PHYS; p++) begin
      bit hold;
      bit relock;
      relock = (m_relock[p] && m_view[p].lock) || (repair_release && m_held[p]);
      // The old lane stays failed through its completion cycle (case C8)
      hold = held_next[p] || relock || keep_hold[p] || (out_next && p == (start ? need_p : m_p)) ||
          (relocked && p == m_p);
      m_relock[p] = relock;
      // A held lane keeps showing failed on lm_status once it has failed
      m_failed_kept[p] = hold && (m_failed_kept[p] || presented[p].failed);
      if (seen_hold[p] != hold)
        fail($sformatf("hold_failed[%0d] %b, model %b", p, seen_hold[p], hold));
    end
    m_reserved = reserved_next;
    m_held = held_next;
    m_dup_seen = dup_now;
    m_commit_pending = commit;
    if (m_cap_valid) m_result = check;

    for (int l = 0; l < int'(NUM_LANES); l++) begin
      int next_entry;
      next_entry = accept_commit ? m_cap_map[l] : map_repaired[l];
      m_kept[l]  = keep_now[l] && next_entry == m_map[l];
    end
    if (accept_commit) begin
      for (int l = 0; l < int'(NUM_LANES); l++) m_map[l] = m_cap_map[l];
      m_count = m_cap_count;
    end else begin
      m_map = map_repaired;
    end

    // Request port
    if (start) begin
      m_req_valid = 1;
      m_req_l = need_l;
      m_req_p = need_p;
      m_req_s = spare;
    end else if (lm_req_ready) begin
      m_req_valid = 0;
    end

    // Hold-off of refused lanes, and a cancelled request still open to its refusal
    if (cancelled) m_cancel_open = 1;
    else if (late_refuse || repair_release || start) m_cancel_open = 0;
    if (take_refuse || late_refuse) begin
      m_holdoff_lanes[m_l] = 1;
      m_holdoff_timer = int'(repair_holdoff);
    end else if (m_holdoff_timer > 1) begin
      m_holdoff_timer--;
    end else begin
      for (int l = 0; l < int'(NUM_LANES); l++) m_holdoff_lanes[l] = 0;
    end

    // Repair state
    if (m_state == R_WAIT_LOCK && !m_view[m_s].lock) m_fresh = 1;
    if (m_state != R_IDLE) m_timer++;
    case (m_state)
      R_IDLE:
      if (start) begin
        m_state = R_REQUEST;
        m_tag = !m_tag;
        m_l = need_l;
        m_p = need_p;
        m_s = spare;
        m_timer = 0;
      end
      R_REQUEST: if (ended_held) m_state = R_IDLE;
 else if (lm_req_ready) m_state = R_RESPONSE;
      R_RESPONSE:
      if (take_accept) begin
        m_state = R_WAIT_LOCK;
        m_fresh = 0;
      end else if (take_refuse || ended_held) m_state = R_IDLE;
      default:   if (relocked || ended_held) m_state = R_IDLE;
    endcase

    // Commit capture and status register
    m_cap_valid = commit;
    if (commit) begin
      for (int l = 0; l < int'(NUM_LANES); l++) m_cap_map[l] = entry(int'(map_shadow[l]));
      m_cap_count = int'(lanes_shadow);
    end
    m_view = presented;
    m_rsp_ready = 1;
  endfunction

  function automatic void model_compare();
    for (int l = 0; l < 8; l++) begin
      int expected;
      expected = (l < int'(NUM_LANES)) ? m_map[l] : NONE;
      if (entry(int'(map_active[l])) != expected)
        fail($sformatf("map[%0d] = %0d, model %0d", l, entry(int'(map_active[l])), expected));
    end
    if (int'(lanes_active) != m_count)
      fail($sformatf("lanes_active %0d, model %0d", lanes_active, m_count));
    if (commit_result != m_result)
      fail($sformatf("commit_result %s, model %s", commit_result.name(), m_result.name()));
    if (commit_pending != m_commit_pending) fail("commit_pending differs from the model");
    if (repair_outstanding != m_outstanding)
      fail($sformatf("repair_outstanding %b, model %b", repair_outstanding, m_outstanding));
    if (repair_pending != m_pending)
      fail($sformatf("repair_pending %b, model %b", repair_pending, m_pending));
    if (lm_req_valid != m_req_valid)
      fail($sformatf("lm_req_valid %b, model %b", lm_req_valid, m_req_valid));
    if (m_req_valid && (int'(lm_req.logical) != m_req_l || int'(lm_req.failed_phys) != m_req_p ||
                        int'(lm_req.spare_phys) != m_req_s))
      fail($sformatf(
           "request (%0d, %0d, %0d), model (%0d, %0d, %0d)",
           lm_req.logical,
           lm_req.failed_phys,
           lm_req.spare_phys,
           m_req_l,
           m_req_p,
           m_req_s
           ));
    if (m_outstanding && (int'(repair_req.logical) != m_l || int'(repair_req.failed_phys) != m_p ||
                          int'(repair_req.spare_phys) != m_s))
      fail("repair status fields differ from the model");
    for (int p = 0; p < NUM_PHYS; p++) begin
      if (reserved[p] != m_reserved[p])
        fail($sformatf("reserved[%0d] %b, model %b", p, reserved[p], m_reserved[p]));
      if (held[p] != m_held[p]) fail($sformatf("held[%0d] %b, model %b", p, held[p], m_held[p]));
      if (hunt_restart[p] != m_hunt_restart[p])
        fail($sformatf("hunt_restart[%0d] %b, model %b", p, hunt_restart[p], m_hunt_restart[p]));
      if (hunt_id_valid[p] != m_hunt_valid[p])
        fail($sformatf("hunt_id_valid[%0d] %b, model %b", p, hunt_id_valid[p], m_hunt_valid[p]));
      if ((hunt_restart[p] || hunt_id_valid[p]) && m_hunt_valid[p] && int'(hunt_id[p]) != m_hunt_id)
        fail($sformatf("hunt_id[%0d] %0d, model %0d", p, hunt_id[p], m_hunt_id));
      if (repair_event[p] != m_repair_event[p]) fail($sformatf("repair_event[%0d] differs", p));
      if (mapped[p] != m_mapped(p)) fail($sformatf("mapped[%0d] differs", p));
      if (group_lanes[p] != (m_mapped(p) || m_hunt_valid[p]))
        fail($sformatf("group_lanes[%0d] %b, model %b", p, group_lanes[p],
                       m_mapped(p) || m_hunt_valid[p]));
      if (lm_status[p].signal_detect != m_view[p].sd || lm_status[p].cdr_lock != m_view[p].cdr ||
          lm_status[p].marker_lock != m_view[p].lock || lm_status[p].aligned != m_view[p].aligned ||
          lm_status[p].failed != (m_view[p].failed || m_failed_kept[p]))
        fail($sformatf("lm_status[%0d] is not last cycle's lane status", p));
    end
    for (int i = 0; i < int'(NUM_IRQ); i++)
    if (irq_event[i] != m_irq[i])
      fail($sformatf("irq_event[%0d] %b, model %b", i, irq_event[i], m_irq[i]));
    if (int'(rsp_dropped_count) != m_dropped)
      fail($sformatf("rsp_dropped_count %0d, model %0d", rsp_dropped_count, m_dropped));
    if (lm_rsp_ready != m_rsp_ready) fail("lm_rsp_ready differs from the model");
  endfunction

  // ---------------------------------------------------------------------
  // Checks that do not depend on the model
  // ---------------------------------------------------------------------

  int unflagged_beats = 0;
  int repairs_done = 0;
  int commits_ok = 0;
  int commits_rejected = 0;
  int dropped_responses = 0;
  int timeouts = 0;
  int refusals = 0;

  function automatic void world_checks();
    // One-to-one
    for (int l = 0; l < 8; l++) begin
      int a;
      a = entry(int'(map_active[l]));
      if (a != NONE && a >= NUM_PHYS) fail($sformatf("map[%0d] names missing lane %0d", l, a));
      for (int m = l + 1; m < 8; m++)
      if (a != NONE && a == entry(int'(map_active[m]))) fail("active map is not one-to-one");
    end

    // No logical lane leaves unflagged with another lane's words, as the
    // crossbar forms its erasure from the same status. The top level erases
    // a held lane as well, which matters after a soft reset has taken its
    // health monitor back to acquisition.
    for (int l = 0; l < int'(lanes_active) && l < int'(NUM_LANES); l++) begin
      int p;
      p = entry(int'(map_active[l]));
      if (p == NONE) continue;
      if (world_healthy(p) && !hold_failed[p] && locked[p] && aligned[p] && lock_id[p] == l &&
          !rogue[p]) begin
        unflagged_beats++;
        if (carries[p] != l)
          fail($sformatf("logical %0d unflagged on physical %0d that carries %0d", l, p, carries[p]
               ));
      end
    end

    // A reserved lane is never mapped
    for (int p = 0; p < NUM_PHYS; p++)
    if (reserved[p] && mapped[p]) fail("reserved lane is mapped");
    if ($countones(reserved) > 1) fail("more than one reservation");

    if (irq_event[IRQ_REPAIR_DONE]) repairs_done++;
    if (irq_event[IRQ_COMMIT_DONE]) commits_ok++;
    if (irq_event[IRQ_COMMIT_ERR]) commits_rejected++;
    if (irq_event[IRQ_RSP_DROPPED]) dropped_responses++;
    if (irq_event[IRQ_REPAIR_TIMEOUT]) timeouts++;
    if (irq_event[IRQ_REPAIR_REFUSED]) refusals++;
  endfunction

  // Request stability, from one cycle to the next
  bit last_valid = 0;
  bit last_ready = 0;
  ajr_remap_req_t last_req;

  function automatic void port_checks();
    if (last_valid && !last_ready && (!lm_req_valid || lm_req != last_req))
      fail("request changed or dropped before it was taken");
    last_valid = lm_req_valid;
    last_ready = lm_req_ready;
    last_req   = lm_req;
  endfunction

  // ---------------------------------------------------------------------
  // One beat: drive inputs at the falling edge, check before the rising
  // edge, then let the model, the link manager and the lanes take the edge
  // ---------------------------------------------------------------------

  bit model_on = 0;
  logic [NUM_PHYS-1:0] seen_hunt_restart = '0;
  logic [NUM_PHYS-1:0] seen_hold = '0;
  logic [NUM_PHYS-1:0] seen_hunt_valid = '0;
  logic [NUM_PHYS-1:0][LANE_ID_W-1:0] seen_hunt_id = '0;
  logic seen_take = '0;
  ajr_remap_req_t seen_req = '0;
  logic [NUM_PHYS-1:0] seen_restart_next = '0;
  bit seen_in_run = 0;

  // Every cycle runs once here, so the model is elaborated once however
  // many places wait for a beat
  always @(negedge clk) begin
    world_drive();
    lm_drive();
    #3;
    if (model_on && rst_n) begin
      model_compare();
      world_checks();
      port_checks();
    end
    // The lanes register the next hunt restart themselves, so the port must show it a cycle later
    if (seen_in_run && rst_n && hunt_restart != seen_restart_next)
      fail($sformatf("hunt_restart %b, its next value a cycle before %b", hunt_restart,
                     seen_restart_next));
    seen_restart_next = hunt_restart_next;
    seen_in_run = rst_n;
    seen_hunt_restart = hunt_restart;
    seen_hold = hold_failed;
    seen_hunt_valid = hunt_id_valid;
    seen_hunt_id = hunt_id;
    seen_take = lm_req_valid && lm_req_ready && rst_n;
    seen_req = lm_req;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
    if (model_on) begin
      if (!rst_n) model_reset();
      else model_step();
    end
    if (seen_take) lm_take(seen_req);
    world_step();
    #1;
    commit = 0;
    repair_release = 0;
  end

  // Tests change inputs after the edge has been taken everywhere
  task automatic beat();
    @(posedge clk);
    #2;
  endtask

  task automatic beats(int n);
    repeat (n) beat();
  endtask

  // Software

  // Software releases held lanes only once the link manager has nothing
  // left in flight that names them
  function automatic bit names_held(ajr_remap_req_t req);
    return held[req.failed_phys] || held[req.spare_phys];
  endfunction

  function automatic bit can_release();
    if (held == '0) return 0;
    if (lm_req_valid && names_held(lm_req)) return 0;
    foreach (lm_inbox[i]) if (names_held(lm_inbox[i].req)) return 0;
    foreach (lm_extra[i])
    if (held[lm_extra[i].failed_phys] || held[lm_extra[i].spare_phys]) return 0;
    return 1;
  endfunction

  task automatic do_commit(int map_values[8], int count);
    for (int l = 0; l < 8; l++)
      map_shadow[l] = (map_values[l] == NONE) ? 4'hF : PHYS_W'(map_values[l]);
    lanes_shadow = 4'(count);
    commit = 1;
    beat();
    beats(3);
  endtask

  function automatic void identity(output int map_values[8]);
    for (int l = 0; l < 8; l++) map_values[l] = (l < int'(NUM_LANES)) ? l : NONE;
  endfunction

  function automatic void current_map(output int map_values[8]);
    for (int l = 0; l < 8; l++) map_values[l] = entry(int'(map_active[l]));
  endfunction

  task automatic expect_result(ajr_commit_result_e expected, string what);
    if (commit_result != expected)
      fail($sformatf("%s: result %s, expected %s", what, commit_result.name(), expected.name()));
  endtask

  task automatic wait_until_idle(int limit);
    int waited;
    waited = 0;
    while ((repair_outstanding || lm_req_valid) && waited < limit) begin
      beat();
      waited++;
    end
    if (repair_outstanding) fail("repair still outstanding");
  endtask

  task automatic restore_world();
    // Bring the link back to the identity arrangement with the spare idle
    int map_values[8];
    repair_en = 0;
    wait_until_idle(20000);
    lm_inbox.delete();
    lm_extra.delete();
    beats(10);
    repair_release = 1;
    beats(2);
    for (int l = 0; l < 8; l++) map_values[l] = NONE;
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_OK, "unmap everything");
    if (hold_failed != '0) fail("a failure is still held after the release");
    for (int p = 0; p < NUM_PHYS; p++) begin
      fail_flag[p] = 0;
      heal[p] = 0;
      sd[p] = 1;
      cdr[p] = 1;
      in_reset[p] = 0;
      partner_send(p, (p < int'(NUM_LANES)) ? p : NONE);
    end
    beats(stale_beats + lock_beats + align_beats + 10);
    identity(map_values);
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_OK, "restore");
    lm_mode = LM_ACCEPT;
    lm_ready_percent = 100;
    lm_delay_min = 2;
    lm_delay_max = 6;
    lm_keep_old_percent = 0;
    lm_repeat_percent = 0;
    lm_partner_moves = 1;
    repair_timeout = 16'd2000;
    repair_en = 1;
    beats(5);
  endtask

  // ---------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------

  task automatic case_commits();
    int map_values[8];
    int spare;
    $display("case: commits and every rejection reason");
    spare = NUM_LANES;

    // Accepted: move the last logical lane to the spare, which carries it too
    partner_send(spare, NUM_LANES - 1);
    beats(lock_beats + align_beats + 5);
    identity(map_values);
    map_values[NUM_LANES-1] = spare;
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_OK, "planned switch");
    if (entry(int'(map_active[NUM_LANES-1])) != spare) fail("planned switch not applied");

    // Two logical lanes on one physical lane
    current_map(map_values);
    if (NUM_LANES >= 2) begin
      map_values[0] = map_values[1];
      do_commit(map_values, NUM_LANES);
      expect_result(COMMIT_NOT_ONE2ONE, "two logical lanes on one physical lane");
    end

    // A missing lane
    current_map(map_values);
    map_values[0] = NUM_PHYS;
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_MISSING_LANE, "missing lane");

    // Duplicate marker IDs: old physical lane still carries the same ID
    partner_send(NUM_LANES - 1, NUM_LANES - 1);
    current_map(map_values);
    if (NUM_LANES >= 2) begin
      map_values[0] = NUM_LANES - 1;
      do_commit(map_values, NUM_LANES);
      expect_result(COMMIT_DUP_ID, "duplicate marker IDs");
    end

    // Bad counts
    current_map(map_values);
    do_commit(map_values, 0);
    expect_result(COMMIT_BAD_COUNT, "zero lanes");
    do_commit(map_values, NUM_LANES + 1);
    expect_result(COMMIT_BAD_COUNT, "too many lanes");

    // Fewer lanes, then back
    do_commit(map_values, 1);
    expect_result(COMMIT_OK, "one lane");
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_OK, "all lanes");
    restore_world();
  endtask

  task automatic fail_lane(int p);
    fail_flag[p] = 1;
    heal[p] = 0;
  endtask

  task automatic case_repair_accept();
    int started;
    $display("case: repair end to end, accepted after a delay");
    lm_mode = LM_ACCEPT;
    lm_delay_min = 20;
    lm_delay_max = 40;
    lm_ready_percent = 30;
    fail_lane(0);
    started = int'(cycle);
    while (!irq_event[IRQ_REPAIR_DONE] && int'(cycle) - started < 5000) beat();
    if (entry(int'(map_active[0])) != NUM_LANES) fail("logical 0 not moved to the spare");
    else $display("  repaired in %0d beats", int'(cycle) - started);
    beats(5);
    // The failed lane recovers and becomes the next spare
    heal[0] = 1;
    beats(5);
    if (mapped[0]) fail("old lane still mapped");
    restore_world();
  endtask

  task automatic case_repair_refused();
    $display("case: repair refused");
    lm_mode = LM_REFUSE;
    fail_lane(1 % NUM_LANES);
    while (!irq_event[IRQ_REPAIR_REFUSED] && cycle < WATCHDOG) beat();
    // The lane is still failed, so the manager would ask again
    repair_en = 0;
    beats(3);
    if (entry(int'(map_active[1%NUM_LANES])) != 1 % NUM_LANES) fail("map changed after a refusal");
    if (reserved != '0) fail("reservation kept after a refusal");
    repair_en = 0;
    restore_world();
  endtask

  task automatic case_timeout();
    int raised;
    $display("case: repair timeout with a silent link manager");
    lm_mode = LM_SILENT;
    repair_timeout = 16'd300;
    fail_lane(0);
    while (!lm_req_valid) beat();
    raised = int'(cycle);
    while (!irq_event[IRQ_REPAIR_TIMEOUT] && int'(cycle) - raised < 1000) beat();
    $display("  timeout %0d beats after the request", int'(cycle) - raised);
    if (int'(cycle) - raised != 300)
      fail("timeout not exactly REPAIR_TIMEOUT beats after the request");
    repair_en = 0;
    restore_world();

    // A timeout while the request still waits for ready
    $display("case: repair timeout before the request is taken");
    lm_ready_percent = 0;
    repair_timeout   = 16'd50;
    fail_lane(0);
    beats(100);
    if (!lm_req_valid) fail("request dropped without being taken");
    if (repair_outstanding) fail("repair still outstanding after its timeout");
    repair_en = 0;
    lm_ready_percent = 100;
    lm_mode = LM_SILENT;
    restore_world();

    // The link manager accepts after the timeout. Both lanes stay held, so
    // software cannot map the spare that the partner is now changing, and
    // nothing is raised until software releases them.
    $display("case: accept that arrives after the timeout");
    if (NUM_LANES >= 2) begin
      int map_values[8];
      lm_mode = LM_ACCEPT;
      lm_delay_min = 500;
      lm_delay_max = 500;
      repair_timeout = 16'd300;
      fail_lane(0);
      while (!irq_event[IRQ_REPAIR_TIMEOUT] && cycle < WATCHDOG) beat();
      beat();
      if (!held[0] || !held[NUM_LANES]) fail("lanes not held after a timeout");
      while (lm_inbox.size() > 0) beat();
      beats(5);
      if (carries[NUM_LANES] != 0) fail("late accept did not move the partner");
      if (lm_req_valid || repair_outstanding) fail("repair raised while lanes are held");
      identity(map_values);
      map_values[1] = NUM_LANES;
      do_commit(map_values, NUM_LANES);
      expect_result(COMMIT_RESERVED, "commit onto a held spare");
      if (!can_release()) fail("nothing in flight, but release not allowed");
      repair_release = 1;
      beat();
      beat();
      lm_delay_min = 5;
      lm_delay_max = 5;
      while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
      if (entry(int'(map_active[0])) != NUM_LANES) fail("repair after release did not complete");
      restore_world();

      // Again, but the failed lane heals while it is held. The partner idled
      // it with the late accept, so it must stay failed until the restarted
      // hunt has dropped its old lock.
      lm_mode = LM_ACCEPT;
      lm_delay_min = 500;
      lm_delay_max = 500;
      repair_timeout = 16'd300;
      fail_lane(0);
      while (!irq_event[IRQ_REPAIR_TIMEOUT] && cycle < WATCHDOG) beat();
      heal[0] = 1;
      while (lm_inbox.size() > 0) beat();
      beats(3);
      if (carries[0] != NONE) fail("late accept did not idle the old lane");
      repair_en = 0;
      repair_release = 1;
      beats(stale_beats + 10);
      if (locked[0]) fail("released lane kept its old lock");
      if (!fail_flag[0]) fail("released lane healed without relocking with its own ID");
      repair_en = 0;
      restore_world();
    end
  endtask

  task automatic case_second_failure();
    $display("case: second failure during an outstanding repair, slow link manager");
    if (NUM_LANES < 2) return;
    lm_mode = LM_ACCEPT;
    lm_delay_min = 200;
    lm_delay_max = 200;
    fail_lane(0);
    beats(20);
    fail_lane(1);
    beats(50);
    if (reserved != (NUM_PHYS'(1) << NUM_LANES)) fail("spare not reserved for the first repair");
    while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
    beats(3);
    // No spare left for the second failure until the first failed lane recovers
    beats(20);
    if (!repair_pending) fail("second failure not pending without a spare");
    heal[0] = 1;
    lm_delay_min = 5;
    lm_delay_max = 5;
    while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
    if (entry(int'(map_active[1])) != 0) fail("second repair did not use the recovered lane");
    restore_world();
  endtask

  task automatic case_stale_response();
    ajr_remap_rsp_t stale;
    $display("case: stale and repeated responses");
    lm_mode = LM_ACCEPT;
    lm_delay_min = 30;
    lm_delay_max = 30;
    lm_repeat_percent = 100;
    fail_lane(0);
    while (!lm_req_valid) beat();
    // A response for another request before the real one
    stale.accept = 1;
    stale.logical = 3'(1 % NUM_LANES);
    stale.failed_phys = 4'(1 % NUM_LANES);
    stale.spare_phys = PHYS_W'(NUM_LANES);
    lm_extra.push_back(stale);
    beats(5);
    // Responses that differ from the request in one field only
    stale = '0;
    stale.tag = lm_req.tag;
    stale.accept = 1;
    stale.logical = lm_req.logical;
    stale.failed_phys = lm_req.failed_phys;
    stale.spare_phys = PHYS_W'((int'(lm_req.spare_phys) + 1) % NUM_PHYS);
    lm_extra.push_back(stale);
    stale.spare_phys  = lm_req.spare_phys;
    stale.failed_phys = PHYS_W'((int'(lm_req.failed_phys) + 1) % NUM_PHYS);
    lm_extra.push_back(stale);
    stale.failed_phys = lm_req.failed_phys;
    stale.logical = 3'((int'(lm_req.logical) + 1) % 8);
    lm_extra.push_back(stale);
    stale.logical = lm_req.logical;
    stale.tag = !lm_req.tag;
    lm_extra.push_back(stale);
    beats(5);
    // The right fields but refused, before the request was even answered
    stale.accept = 0;
    stale.logical = lm_req.logical;
    stale.failed_phys = lm_req.failed_phys;
    stale.spare_phys = lm_req.spare_phys;
    while (lm_req_valid) beat();
    while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
    beats(5);
    lm_extra.push_back(stale);
    beats(5);
    if (entry(int'(map_active[0])) != NUM_LANES) fail("stale refusal undid the repair");
    if (dropped_responses < 3) fail($sformatf("only %0d responses dropped", dropped_responses));
    restore_world();
  endtask

  task automatic case_commit_reserved();
    int map_values[8];
    $display("case: software commit that maps the reserved spare");
    lm_mode = LM_ACCEPT;
    lm_delay_min = 100;
    lm_delay_max = 100;
    fail_lane(0);
    while (!repair_outstanding) beat();
    identity(map_values);
    map_values[0] = NUM_LANES;
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_RESERVED, "commit onto the reserved spare");
    // Moving the lane under repair anywhere else is refused as well
    identity(map_values);
    map_values[0] = NONE;
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_RESERVED, "commit that moves the lane under repair");
    while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
    if (entry(int'(map_active[0])) != NUM_LANES)
      fail("repair did not complete after the rejected commit");
    restore_world();
  endtask

  task automatic case_no_spare();
    $display("case: no eligible spare, then the spare becomes eligible");
    cdr[NUM_LANES] = 0;
    beats(5);
    fail_lane(0);
    beats(30);
    if (!repair_pending) fail("repair not pending without a spare");
    if (lm_req_valid) fail("request raised without a spare");
    cdr[NUM_LANES] = 1;
    while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
    if (entry(int'(map_active[0])) != NUM_LANES) fail("pending repair did not complete");
    restore_world();
  endtask

  task automatic case_recover_first();
    $display("case: failed lane recovers before a spare appears");
    sd[NUM_LANES] = 0;
    beats(5);
    fail_lane(0);
    beats(30);
    if (!repair_pending) fail("repair not pending");
    heal[0] = 1;
    beats(5);
    if (repair_pending) fail("pending repair not cancelled by the recovery");
    sd[NUM_LANES] = 1;
    beats(50);
    if (repair_outstanding || lm_req_valid) fail("repair started after the lane recovered");
    restore_world();

    // A recovery with another ID does not end the need
    if (NUM_LANES >= 2) begin
      $display("case: failed lane recovers with another ID");
      sd[NUM_LANES] = 0;
      beats(5);
      fail_lane(0);
      beats(30);
      rogue[0] = 1;
      partner_send(0, 1);
      beats(stale_beats + 2);
      heal[0] = 1;
      beats(stale_beats + lock_beats + align_beats + 10);
      if (!locked[0] || lock_id[0] != 1) fail("lane 0 did not relock with ID 1");
      if (!fail_flag[0]) fail("failure cleared by a relock with another ID");
      if (!repair_pending) fail("need ended by a recovery with another ID");
      partner_send(0, 0);
      sd[NUM_LANES] = 1;
      while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
      if (entry(int'(map_active[0])) != NUM_LANES)
        fail("repair after a wrong-ID recovery did not complete");
      restore_world();
      rogue[0] = 0;
    end
  endtask

  task automatic case_duplicate_spare();
    int started;
    bit seen;
    $display("case: spare carrying a duplicate ID is never mapped while the original is healthy");
    if (NUM_LANES < 3) return;

    // The partner puts logical 1 on the spare as well, which is reported
    partner_send(NUM_LANES, 1);
    seen = 0;
    for (int b = 0; b < lock_beats + align_beats + 10; b++) begin
      beat();
      if (irq_event[IRQ_DUP_ID]) seen = 1;
    end
    if (!seen) fail("duplicate ID not reported");

    // Logical 0 fails and the link manager accepts the spare, but the
    // partner never moves lane 0 there, so the spare keeps showing ID 1
    lm_mode = LM_ACCEPT;
    lm_partner_moves = 0;
    repair_timeout = 16'd600;
    fail_lane(0);
    started = int'(cycle);
    while (int'(cycle) - started < 700) begin
      beat();
      if (entry(int'(map_active[0])) == NUM_LANES) fail("spare showing another ID was mapped");
    end
    if (timeouts == 0) fail("repair onto the duplicate spare did not time out");
    repair_en = 0;
    restore_world();

    // A misconfigured partner sends logical 0 on mapped physical lane 2 as
    // well. The repair of logical 0 then waits until lane 2 shows its own ID.
    lm_mode  = LM_ACCEPT;
    rogue[2] = 1;
    partner_send(2, 0);
    beats(lock_beats + align_beats + stale_beats + 10);
    fail_lane(0);
    while (!hunt_restart[NUM_LANES]) beat();
    for (int b = 0; b < lock_beats + align_beats + 60; b++) begin
      beat();
      if (entry(int'(map_active[0])) == NUM_LANES)
        fail("spare mapped while a mapped lane shows the same ID");
    end
    if (!(locked[NUM_LANES] && lock_id[NUM_LANES] == 0 && locked[2] && lock_id[2] == 0))
      fail("duplicate-ID case did not set up both lanes locked with ID 0");
    partner_send(2, 2);
    started = int'(cycle);
    while (!irq_event[IRQ_REPAIR_DONE] && int'(cycle) - started < 1000) beat();
    if (entry(int'(map_active[0])) != NUM_LANES)
      fail("repair did not complete once the duplicate went away");
    restore_world();
    rogue[2] = 0;
  endtask

  // Software maps a lane by hand in the same cycle as the repair completes
  task automatic case_commit_meets_completion();
    int map_values[8];
    int done_at;
    $display("case: commit checked in the cycle a repair completes");
    lm_mode = LM_ACCEPT;
    fail_lane(0);
    while (!hunt_restart[NUM_LANES]) beat();
    // Lock comes lock_beats + align_beats after the restart, so aim the
    // commit's check at the completion cycle
    done_at = -1;
    for (int b = 0; b < lock_beats + align_beats + 40 && done_at < 0; b++) begin
      if (dut.u_repair.relocked) done_at = int'(cycle);
      else if (locked[NUM_LANES] && aligned[NUM_LANES] && b > 2) begin
        identity(map_values);
        if (NUM_LANES >= 2) map_values[1] = NONE;
        for (int l = 0; l < 8; l++)
        map_shadow[l] = (map_values[l] == NONE) ? 4'hF : PHYS_W'(map_values[l]);
        lanes_shadow = 4'(NUM_LANES);
        commit = 1;
      end
      beat();
    end
    beats(10);
    if (met_commit_completion == 0) fail("no commit was checked in a completion cycle");
    restore_world();
  endtask

  // The counterexamples of the repair protocol chapter, C1 to C7. C4 is
  // the second half of case_duplicate_spare.
  task automatic case_protocol();
    int map_values[8];
    int spare;
    int dropped_before;
    if (NUM_LANES < 2) return;
    spare = NUM_LANES;

    $display("case C1: software maps a lane a marker period after the partner idled it");
    identity(map_values);
    map_values[1] = NONE;
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_OK, "C1 unmap");
    partner_send(1, NONE);
    beats(stale_beats + 5);
    identity(map_values);
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_OK, "C1 map again");
    beats(lock_beats + 20);
    if (locked[1]) fail("C1: idle lane relocked");
    restore_world();

    $display("case C2: late accept of a request taken after its timeout");
    lm_mode = LM_ACCEPT;
    lm_ready_percent = 0;
    lm_delay_min = 5;
    lm_delay_max = 5;
    repair_timeout = 16'd100;
    fail_lane(0);
    while (!irq_event[IRQ_REPAIR_TIMEOUT] && cycle < WATCHDOG) beat();
    heal[0] = 1;
    lm_ready_percent = 100;
    while ((lm_req_valid || lm_inbox.size() > 0) && cycle < WATCHDOG) beat();
    beats(3);
    if (carries[0] != NONE || carries[spare] != 0) fail("C2: late accept did not move the partner");
    beats(stale_beats + lock_beats + align_beats + 10);
    if (!fail_flag[0]) fail("C2: held lane recovered before its release");
    repair_en = 0;
    repair_release = 1;
    beats(2);
    restore_world();

    $display("case C3: commit that gives the lane under repair to another logical lane");
    identity(map_values);
    map_values[0] = 1;
    map_values[1] = 0;
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_OK, "C3 swap");
    lm_mode = LM_ACCEPT;
    lm_delay_min = 200;
    lm_delay_max = 200;
    fail_lane(0);
    while (!(repair_outstanding && !lm_req_valid) && cycle < WATCHDOG) beat();
    identity(map_values);
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_RESERVED, "C3 commit that moves the lane under repair");
    heal[0] = 1;
    beats(600);
    repair_en = 0;
    restore_world();

    $display("case C5: repeated refusal arriving around the retry");
    identity(map_values);
    for (int l = 1; l < 8; l++) map_values[l] = NONE;
    do_commit(map_values, NUM_LANES);
    lm_mode = LM_REFUSE;
    lm_repeat_percent = 100;
    dropped_before = dropped_responses;
    fail_lane(0);
    while (!irq_event[IRQ_REPAIR_REFUSED] && cycle < WATCHDOG) beat();
    lm_mode = LM_ACCEPT;
    lm_repeat_percent = 0;
    beat();
    while (!irq_event[IRQ_REPAIR_DONE] && !irq_event[IRQ_REPAIR_REFUSED] && cycle < WATCHDOG)
      beat();
    if (!irq_event[IRQ_REPAIR_DONE]) fail("C5: the copy of the refusal ended the retry");
    if (dropped_responses == dropped_before) fail("C5: the copy was not dropped");
    repair_en = 0;
    restore_world();

    $display("case C6: nothing is raised while lanes are held");
    identity(map_values);
    for (int l = 1; l < 8; l++) map_values[l] = NONE;
    do_commit(map_values, NUM_LANES);
    lm_mode = LM_REFUSE;
    fail_lane(0);
    while (!irq_event[IRQ_REPAIR_REFUSED] && cycle < WATCHDOG) beat();
    // The retry goes to physical lane 2 and is never taken
    cdr[1] = 0;
    lm_ready_percent = 0;
    repair_timeout = 16'd80;
    while (!irq_event[IRQ_REPAIR_TIMEOUT] && cycle < WATCHDOG) beat();
    cdr[1] = 1;
    begin
      ajr_remap_rsp_t copy;
      copy = '0;
      copy.logical = 0;
      copy.failed_phys = 0;
      copy.spare_phys = 1;
      lm_extra.push_back(copy);
    end
    beats(60);
    if (repair_outstanding) fail("C6: a repair was raised while lanes were held");
    lm_ready_percent = 100;
    lm_mode = LM_SILENT;
    repair_en = 0;
    restore_world();

    $display("case C7: the old lane loses its lock at completion");
    lm_mode = LM_ACCEPT;
    fail_lane(0);
    heal[0] = 1;
    while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
    identity(map_values);
    do_commit(map_values, NUM_LANES);
    expect_result(COMMIT_OK, "C7 map the old lane again");
    beats(lock_beats + align_beats + 20);
    if (locked[0]) fail("C7: old lane kept or regained a lock");
    repair_en = 0;
    restore_world();
  endtask

  // Events of the simultaneous-events table, aimed at one cycle
  task automatic case_races();
    int map_values[8];
    $display(
        "case: commit checked in the cycle a request is raised, response in the timeout cycle");
    if (NUM_LANES < 2) return;
    identity(map_values);
    map_values[1] = NUM_LANES;
    for (int l = 0; l < 8; l++)
      map_shadow[l] = (map_values[l] == NONE) ? 4'hF : PHYS_W'(map_values[l]);
    lanes_shadow = 4'(NUM_LANES);
    commit = 1;
    beat();
    fail_lane(0);
    beats(4);
    expect_result(COMMIT_RESERVED, "commit checked with the spare reserved in the same cycle");
    if (met_commit_request == 0) fail("commit and request did not meet");
    repair_en = 0;
    restore_world();

    for (int delay = 20; delay <= 26; delay++) begin
      lm_mode = LM_ACCEPT;
      lm_delay_min = delay;
      lm_delay_max = delay;
      repair_timeout = 16'd24;
      fail_lane(0);
      beats(60);
      repair_en = 0;
      restore_world();
    end
    if (met_response_timeout == 0) fail("no response met its timeout");
  endtask


  // A refused lane is asked for again exactly REPAIR_HOLDOFF beats later,
  // while another failed lane may be served in the meantime
  task automatic case_holdoff();
    int refused_at;
    $display("case: hold-off after a refusal");
    lm_mode = LM_REFUSE;
    lm_delay_min = 3;
    lm_delay_max = 3;
    repair_holdoff = 16'd300;
    fail_lane(0);
    while (!irq_event[IRQ_REPAIR_REFUSED] && cycle < WATCHDOG) beat();
    refused_at = int'(cycle);
    while (!lm_req_valid && int'(cycle) - refused_at < 1000) beat();
    $display("  new request %0d beats after the refusal was reported", int'(cycle) - refused_at);
    if (int'(cycle) - refused_at != 300) fail("request not exactly REPAIR_HOLDOFF beats later");
    if (lm_req.logical != 0) fail("request after the hold-off is not for logical 0");
    repair_en = 0;
    restore_world();

    if (NUM_LANES >= 2) begin
      lm_mode = LM_REFUSE;
      repair_holdoff = 16'd400;
      fail_lane(0);
      while (!irq_event[IRQ_REPAIR_REFUSED] && cycle < WATCHDOG) beat();
      refused_at = int'(cycle);
      fail_lane(1);
      while (!lm_req_valid && int'(cycle) - refused_at < 1000) beat();
      if (int'(cycle) - refused_at >= 400) fail("other failed lane waited for the hold-off");
      if (lm_req.logical != 1) fail("request during the hold-off is not for logical 1");
      repair_en = 0;
      restore_world();
    end
    repair_holdoff = 16'd0;
  endtask

  // Clearing repair enable ends an outstanding repair with both lanes held
  task automatic case_repair_disable();
    int dropped_before;
    int spare;
    spare = NUM_LANES;

    $display("case: repair enable cleared while the request waits for ready");
    lm_mode = LM_ACCEPT;
    lm_ready_percent = 0;
    fail_lane(0);
    while (!lm_req_valid && cycle < WATCHDOG) beat();
    beats(5);
    repair_en = 0;
    beats(2);
    if (repair_outstanding) fail("repair still outstanding after repair enable was cleared");
    if (!held[0] || !held[spare]) fail("lanes not held after repair enable was cleared");
    if (reserved != '0) fail("reservation kept after repair enable was cleared");
    if (!lm_req_valid) fail("request withdrawn before it was taken");
    if (!hold_failed[0]) fail("failed lane not kept failed");
    // The request is taken and accepted late, and the answer is dropped
    dropped_before = dropped_responses;
    lm_ready_percent = 100;
    while ((lm_req_valid || lm_inbox.size() > 0) && cycle < WATCHDOG) beat();
    beats(3);
    if (dropped_responses == dropped_before) fail("late answer after the cancel not dropped");
    if (entry(int'(map_active[0])) != 0) fail("map changed by a cancelled repair");
    if (hunt_id_valid != '0) fail("hunt ID set by a cancelled repair");
    beats(stale_beats + lock_beats + align_beats + 10);
    if (!fail_flag[0]) fail("failed lane recovered while held");
    if (lm_req_valid || repair_outstanding) fail("request raised with repair disabled");
    restore_world();

    $display("case: repair enable cleared, then the link manager refuses");
    lm_mode = LM_REFUSE;
    lm_delay_min = 40;
    lm_delay_max = 40;
    fail_lane(0);
    while (!(lm_req_valid && lm_req_ready) && cycle < WATCHDOG) beat();
    beats(3);
    repair_en = 0;
    beats(2);
    if (!held[0] || !held[spare]) fail("lanes not held after repair enable was cleared");
    dropped_before = dropped_responses;
    while (!irq_event[IRQ_REPAIR_REFUSED] && cycle < WATCHDOG) beat();
    beat();
    if (held != '0) fail("refusal of the cancelled request did not release its lanes");
    if (dropped_responses != dropped_before) fail("refusal of the cancelled request counted as dropped");
    if (entry(int'(map_active[0])) != 0) fail("map changed by a cancelled repair");
    beats(50);
    if (lm_req_valid || repair_outstanding) fail("request raised with repair disabled");
    restore_world();

    $display("case: repair enable cleared while the accepted spare relocks");
    lm_mode = LM_ACCEPT;
    lm_delay_min = 5;
    lm_delay_max = 5;
    fail_lane(0);
    while (!hunt_restart[spare] && cycle < WATCHDOG) beat();
    beat();
    if (!group_lanes[spare]) fail("accepted spare may not form the group");
    repair_en = 0;
    beats(2);
    if (repair_outstanding || !held[0] || !held[spare]) fail("accepted repair not ended with a hold");
    if (group_lanes[spare]) fail("spare of a cancelled repair still counts for the group");
    beats(lock_beats + align_beats + 20);
    if (entry(int'(map_active[0])) != 0) fail("cancelled repair completed");
    restore_world();
  endtask

  // A soft reset of a failed lane takes its health monitor to acquisition,
  // but the need for a repair and the hold stay until it relocks with its ID
  task automatic case_soft_reset_failed();
    int spare;
    spare = NUM_LANES;
    $display("case: soft reset of a failed lane waiting for a spare");
    sd[spare] = 0;
    beats(5);
    fail_lane(0);
    beats(30);
    if (!repair_pending) fail("repair not pending");
    in_reset[0] = 1;
    beats(20);
    if (fail_flag[0]) fail("soft reset did not clear the stand-in's failure");
    if (!repair_pending) fail("soft reset cancelled the pending repair");
    if (!hold_failed[0]) fail("soft reset ended the hold");
    in_reset[0] = 0;
    // The partner still sends logical 0 there, so the lane relocks with its ID
    beats(lock_beats + 5);
    if (repair_pending) fail("relock with the own ID did not cancel the need");
    if (hold_failed[0]) fail("hold kept after the relock with the own ID");
    sd[spare] = 1;
    beats(50);
    if (repair_outstanding || lm_req_valid) fail("repair raised after the lane came back");
    restore_world();

    if (NUM_LANES >= 2) begin
      $display("case: soft reset of a failed lane that relocks with another ID");
      sd[spare] = 0;
      beats(5);
      fail_lane(0);
      beats(30);
      in_reset[0] = 1;
      rogue[0] = 1;
      partner_send(0, 1);
      beats(20);
      in_reset[0] = 0;
      beats(lock_beats + align_beats + 10);
      if (!locked[0] || lock_id[0] != 1) fail("lane 0 did not relock with ID 1");
      if (!repair_pending) fail("need ended by a soft reset and a relock with another ID");
      if (!hold_failed[0]) fail("hold ended by a soft reset and a relock with another ID");
      partner_send(0, 0);
      sd[spare] = 1;
      while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
      if (entry(int'(map_active[0])) != spare) fail("repair after the soft reset did not complete");
      restore_world();
      rogue[0] = 0;
    end

    $display("case: soft reset of the failed lane of an outstanding repair");
    lm_mode = LM_ACCEPT;
    lm_delay_min = 100;
    lm_delay_max = 100;
    fail_lane(0);
    while (!repair_outstanding && cycle < WATCHDOG) beat();
    in_reset[0] = 1;
    beats(20);
    in_reset[0] = 0;
    while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
    if (entry(int'(map_active[0])) != spare) fail("repair did not survive a soft reset of its lane");
    restore_world();
  endtask

  // A lane that never comes up after reset is repaired once it is declared
  // failed, and the accepted spare may form the group on its own
  task automatic case_dead_from_reset();
    int spare;
    spare = NUM_LANES;
    $display("case: mapped lane dead from reset");
    lm_mode = LM_ACCEPT;
    sd[0] = 0;
    @(negedge clk);
    #2 rst_n = 0;
    lm_inbox.delete();
    lm_extra.delete();
    beats(2);
    rst_n = 1;
    last_valid = 0;
    beats(200);
    if (locked[0] || lm_req_valid || repair_outstanding) fail("dead lane raised something early");
    fail_lane(0);
    while (!hunt_restart[spare] && cycle < WATCHDOG) beat();
    beat();
    if (!group_lanes[spare]) fail("accepted spare may not form the group");
    partner_send(0, NONE);
    while (!irq_event[IRQ_REPAIR_DONE] && cycle < WATCHDOG) beat();
    if (entry(int'(map_active[0])) != spare) fail("dead lane not repaired");
    sd[0] = 1;
    restore_world();
  endtask

  // ---------------------------------------------------------------------
  // Random run
  // ---------------------------------------------------------------------

  task automatic random_commit();
    int map_values[8];
    int kind;
    current_map(map_values);
    kind = rand_range(0, 9);
    if (kind < 4) begin
      // Swap in an unmapped lane that the partner has not changed lately
      int l;
      int p;
      l = rand_range(0, NUM_LANES - 1);
      p = rand_range(0, NUM_PHYS - 1);
      if (int'(cycle) - changed_at[p] > stale_beats + 2) map_values[l] = p;
    end else if (kind < 6) begin
      map_values[rand_range(0, NUM_LANES-1)] = rand_range(0, 15);
    end else if (kind < 7) begin
      map_values[rand_range(0, NUM_LANES-1)] = NONE;
    end
    for (int l = 0; l < 8; l++)
      map_shadow[l] = (map_values[l] == NONE) ? 4'hF : PHYS_W'(map_values[l]);
    lanes_shadow = chance(80) ? lanes_active : 4'(rand_range(0, 9));
    commit = 1;
  endtask

  task automatic case_random();
    $display("case: random run, %0d beats", RANDOM_BEATS);
    lm_mode = LM_RANDOM;
    lm_ready_percent = 60;
    lm_delay_min = 1;
    lm_delay_max = 400;
    lm_keep_old_percent = 30;
    lm_repeat_percent = 10;
    repair_timeout = 16'd1500;
    for (int b = 0; b < int'(RANDOM_BEATS); b++) begin
      int p;
      p = rand_range(0, NUM_PHYS - 1);
      if (rand_range(0, 599) == 0) fail_flag[p] = 1;
      if (rand_range(0, 299) == 0) heal[p] = 1;
      if (rand_range(0, 1999) == 0) cdr[p] = !cdr[p];
      if (rand_range(0, 2999) == 0) sd[p] = !sd[p];
      if (rand_range(0, 4999) == 0) in_reset[p] = !in_reset[p];
      if (rand_range(0, 999) == 0) sd[p] = 1;
      if (rand_range(0, 999) == 0) cdr[p] = 1;
      if (rand_range(0, 999) == 0) in_reset[p] = 0;
      // The partner changes only lanes that nothing maps or reserves
      if (rand_range(0, 2999) == 0 && !mapped[p] && !reserved[p])
        partner_send(p, chance(30) ? NONE : rand_range(0, NUM_LANES - 1));
      if (rand_range(0, 799) == 0) random_commit();
      if (rand_range(0, 2999) == 0) repair_en = !repair_en;
      if (rand_range(0, 199) == 0 && can_release()) repair_release = 1;
      if (rand_range(0, 4999) == 0) lm_delay_max = chance(50) ? 3000 : 400;
      if (rand_range(0, 4999) == 0) repair_holdoff = chance(50) ? 16'(rand_range(0, 600)) : '0;
      if (rand_range(0, 999) == 0) repair_en = 1;
      if (rand_range(0, 4999) == 0) begin
        ajr_remap_rsp_t junk;
        junk = ajr_remap_rsp_t'(12'(rand32()));
        lm_extra.push_back(junk);
      end
      if (rand_range(0, 59999) == 0) begin
        // Reset in mid-traffic, with the link manager forgetting its queue
        @(negedge clk);
        #2 rst_n = 0;
        #1;
        if (lm_req_valid || lm_rsp_ready || lm_status != '0 || reserved != '0)
          fail("outputs not at their reset values during reset");
        lm_inbox.delete();
        lm_extra.delete();
        beats(2);
        rst_n = 1;
        last_valid = 0;
        for (int q = 0; q < NUM_PHYS; q++) partner_send(q, (q < int'(NUM_LANES)) ? q : NONE);
      end
      beat();
    end
    $display(
        "  %0d repairs, %0d commits accepted, %0d rejected, %0d responses dropped, %0d timeouts, %0d refusals, %0d unflagged lane-beats",
        repairs_done, commits_ok, commits_rejected, dropped_responses, timeouts, refusals,
        unflagged_beats);
    $display(
        "  met: commit with completion %0d, commit with request %0d, response with failure %0d, response at timeout %0d",
        met_commit_completion, met_commit_request, met_response_failure, met_response_timeout);
    if (repairs_done == 0 || commits_ok == 0 || commits_rejected == 0 || dropped_responses == 0)
      fail("random run did not exercise repairs, commits and dropped responses");
  endtask

  initial begin
    world_init();
    model_reset();
    rst_n = 0;
    beats(3);
    rst_n = 1;
    model_on = 1;
    beats(5);
    if (DIRECTED) begin
      case_commits();
      case_repair_accept();
      case_repair_refused();
      case_timeout();
      case_second_failure();
      case_stale_response();
      case_commit_reserved();
      case_no_spare();
      case_recover_first();
      case_duplicate_spare();
      case_commit_meets_completion();
      case_races();
      case_protocol();
      case_holdoff();
      case_repair_disable();
      case_soft_reset_failed();
      case_dead_from_reset();
    end
    case_random();
    beats(5);
    if (errors == 0) begin
      passed = 1;
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
