// Aljanah-RX receiver back end, top level
module ajr_top #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    parameter type lane_status_t = ajr_pkg::ajr_lane_status_t,
    parameter type remap_req_t = ajr_pkg::ajr_remap_req_t,
    parameter type remap_rsp_t = ajr_pkg::ajr_remap_rsp_t,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG),
    localparam int unsigned TDATA_W = CFG.NUM_LANES * CFG.P * ajr_pkg::SYM_W
) (
    input logic clk,
    input logic rst_n,

    // ADC and phase interpolators
    input  logic [     NUM_PHYS-1:0]                                        adc_valid,
    input  logic [     NUM_PHYS-1:0][        CFG.P-1:0][ajr_pkg::ADC_W-1:0] adc_data,
    output logic [     NUM_PHYS-1:0][ajr_pkg::PI_W-1:0]                     pi_code,
    output logic [ajr_pkg::PI_W-1:0]                                        ref_pi_code,

    // Bonded output
    output logic                     m_axis_tvalid,
    output logic [      TDATA_W-1:0] m_axis_tdata,
    output logic [CFG.NUM_LANES-1:0] m_axis_tuser,

    // APB4
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic [  ajr_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [  ajr_pkg::APB_DATA_W-1:0] pwdata,
    input  logic [ajr_pkg::APB_DATA_W/8-1:0] pstrb,
    input  logic [                      2:0] pprot,
    output logic                             pready,
    output logic [  ajr_pkg::APB_DATA_W-1:0] prdata,
    output logic                             pslverr,
    output logic                             irq,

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

  // Reset
  logic rst_sync_n;

  ajr_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_sync_n)
  );

  // Register block
  ajr_apb_req_t apb_req;
  ajr_apb_rsp_t apb_rsp;
  ajr_glob_cfg_t glob_cfg;
  ajr_glob_stat_t glob_stat;
  logic [NUM_IRQ-1:0] irq_event;
  ajr_lane_cfg_t [NUM_PHYS-1:0] lane_cfg;
  ajr_lane_stat_t [NUM_PHYS-1:0] lane_stat;
  ajr_lane_event_t [NUM_PHYS-1:0] lane_event;

  always_comb begin
    apb_req = '0;
    apb_req.psel = psel;
    apb_req.penable = penable;
    apb_req.pwrite = pwrite;
    apb_req.paddr = paddr;
    apb_req.pwdata = pwdata;
    apb_req.pstrb = pstrb;
    apb_req.pprot = pprot;
  end

  assign pready  = apb_rsp.pready;
  assign prdata  = apb_rsp.prdata;
  assign pslverr = apb_rsp.pslverr;

  ajr_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .glob_cfg(glob_cfg),
      .glob_stat(glob_stat),
      .irq_event(irq_event),
      .lane_cfg(lane_cfg),
      .lane_stat(lane_stat),
      .lane_event(lane_event),
      .irq(irq)
  );

  // Lanes
  logic [NUM_PHYS-1:0] mapped;
  logic [NUM_PHYS-1:0] hold_failed;
  logic signed [STEP_W-1:0] freq;
  logic freq_valid;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] lane_freq;
  logic [NUM_PHYS-1:0] lane_freq_valid;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] lane_common_step;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] lane_transfer;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] lane_step;
  logic signed [NUM_PHYS-1:0][INTEG_W-1:0] lane_integrator;
  logic [NUM_PHYS-1:0] lane_tracking;
  logic [NUM_PHYS-1:0] lane_healthy;
  logic [NUM_PHYS-1:0] lane_watch_armed;
  logic [NUM_PHYS-1:0] hunt_restart_next;
  logic [NUM_PHYS-1:0][LANE_ID_W-1:0] hunt_id;
  logic [NUM_PHYS-1:0] hunt_id_valid;
  logic [NUM_PHYS-1:0] beat_valid;
  logic [NUM_PHYS-1:0][CFG.P-1:0][SYM_W-1:0] beat_data;
  logic [NUM_PHYS-1:0] beat_marker;
  logic [NUM_PHYS-1:0] beat_marker_good;
  logic [NUM_PHYS-1:0][SEQ_W-1:0] beat_seq;
  logic [NUM_PHYS-1:0] good_now;
  logic [NUM_PHYS-1:0] marker_lock;
  logic [NUM_PHYS-1:0][LANE_ID_W-1:0] marker_id;
  logic [NUM_PHYS-1:0] cdr_lock;
  logic [NUM_PHYS-1:0] failed;
  logic [NUM_PHYS-1:0] failed_event;
  logic [NUM_PHYS-1:0] lock_loss_event;
  logic [NUM_PHYS-1:0] pd_valid;
  ajr_pd_pos_t [NUM_PHYS-1:0][CFG.K-1:0] pd;
  ajr_lane_stat_t [NUM_PHYS-1:0] lane_core_stat;
  ajr_lane_event_t [NUM_PHYS-1:0] lane_core_event;
  logic [NUM_PHYS-1:0] soft_reset;

  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_lane
    ajr_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_sync_n),
        .adc_valid(adc_valid[p]),
        .adc_data(adc_data[p]),
        .pi_code(pi_code[p]),
        .lane_cfg(lane_cfg[p]),
        .mse_thresh(glob_cfg.mse_thresh),
        .mse_window_log2(glob_cfg.mse_window_log2),
        .burst_thresh(glob_cfg.burst_err_thresh),
        .bad_marker_thresh(glob_cfg.bad_marker_thresh),
        .closed_thresh(glob_cfg.closed_thresh),
        .energy_limit(glob_cfg.energy_limit),
        .excursion_limit(glob_cfg.excursion_limit),
        .acq_timeout(glob_cfg.acq_timeout),
        .quality_limit(glob_cfg.quality_limit),
        .freq(lane_freq[p]),
        .freq_valid(lane_freq_valid[p]),
        .common_step(lane_common_step[p]),
        .transfer(lane_transfer[p]),
        .step(lane_step[p]),
        .integrator(lane_integrator[p]),
        .tracking(lane_tracking[p]),
        .healthy(lane_healthy[p]),
        .watch_armed(lane_watch_armed[p]),
        .mapped(mapped[p]),
        .hold_failed(hold_failed[p]),
        .hunt_restart_next(hunt_restart_next[p]),
        .hunt_id(hunt_id[p]),
        .hunt_id_valid(hunt_id_valid[p]),
        .beat_valid(beat_valid[p]),
        .beat_data(beat_data[p]),
        .beat_marker(beat_marker[p]),
        .beat_marker_good(beat_marker_good[p]),
        .beat_seq(beat_seq[p]),
        .good_now(good_now[p]),
        .marker_lock(marker_lock[p]),
        .marker_id(marker_id[p]),
        .cdr_lock(cdr_lock[p]),
        .failed(failed[p]),
        .failed_event(failed_event[p]),
        .lock_loss_event(lock_loss_event[p]),
        .pd_valid(pd_valid[p]),
        .pd(pd[p]),
        .lane_stat(lane_core_stat[p]),
        .lane_event(lane_core_event[p]),
        .lane_reset(soft_reset[p])
    );
  end

  // Frequency sharing
  logic [PHYS_W-1:0] master;
  logic master_valid;
  logic master_change;
  logic [NUM_PHYS-1:0] is_master;

  always_comb begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      is_master[p] = master_valid && master == PHYS_W'(p);
    end
  end

  ajr_freq_share #(
      .CFG(CFG)
  ) u_freq_share (
      .clk(clk),
      .rst_n(rst_sync_n),
      .enable(glob_cfg.freq_share_en),
      .pref_master(glob_cfg.pref_master),
      .transfer_shift(glob_cfg.transfer_shift),
      .healthy(lane_healthy),
      .tracking(lane_tracking),
      .integrator(lane_integrator),
      .step(lane_step),
      .watch_armed(lane_watch_armed),
      .freq(freq),
      .freq_valid(freq_valid),
      // The lanes take their own copies of these
      /* verilator lint_off PINCONNECTEMPTY */
      .transfer(),
      .common_step(),
      /* verilator lint_on PINCONNECTEMPTY */
      .master(master),
      .master_valid(master_valid),
      .master_change(master_change),
      .ref_pi_code(ref_pi_code),
      .lane_freq(lane_freq),
      .lane_freq_valid(lane_freq_valid),
      .lane_transfer(lane_transfer),
      .lane_common_step(lane_common_step)
  );

  // Lane manager
  logic [7:0][PHYS_W-1:0] map_active;
  logic [3:0] lanes_active;
  logic [NUM_PHYS-1:0] reserved;
  logic [NUM_PHYS-1:0] held;
  logic [NUM_PHYS-1:0] failed_or_held;
  logic [NUM_PHYS-1:0] group_lanes;
  logic [NUM_PHYS-1:0] aligned;
  logic [NUM_PHYS-1:0] repair_event;
  lane_status_t [NUM_PHYS-1:0] lane_status;
  logic [NUM_IRQ-1:0] lane_mgr_irq;

  always_comb begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      lane_status[p] = '0;
      lane_status[p].signal_detect = lane_core_stat[p].signal_detect;
      lane_status[p].cdr_lock = cdr_lock[p];
      lane_status[p].marker_lock = marker_lock[p];
      lane_status[p].marker_id = marker_id[p];
      lane_status[p].aligned = aligned[p];
      lane_status[p].failed = failed[p];
      lane_status[p].master = is_master[p];
    end
  end

  ajr_lane_mgr #(
      .CFG(CFG),
      .lane_status_t(lane_status_t),
      .remap_req_t(remap_req_t),
      .remap_rsp_t(remap_rsp_t)
  ) u_lane_mgr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .map_shadow(glob_cfg.map_shadow),
      .lanes_shadow(glob_cfg.lanes_shadow),
      .commit(glob_cfg.commit),
      .repair_en(glob_cfg.repair_en),
      .repair_timeout(glob_cfg.repair_timeout),
      .repair_holdoff(glob_cfg.repair_holdoff),
      .repair_release(glob_cfg.repair_release),
      .lane_status(lane_status),
      .lane_reset(soft_reset),
      .map_active(map_active),
      .lanes_active(lanes_active),
      .commit_pending(glob_stat.commit_pending),
      .commit_result(glob_stat.commit_result),
      .mapped(mapped),
      .group_lanes(group_lanes),
      .repair_outstanding(glob_stat.repair_outstanding),
      .repair_pending(glob_stat.repair_pending),
      .repair_req(glob_stat.repair_req),
      .reserved(reserved),
      .held(held),
      .hold_failed(hold_failed),
      // The lanes register the next value at their entry
      /* verilator lint_off PINCONNECTEMPTY */
      .hunt_restart(),
      /* verilator lint_on PINCONNECTEMPTY */
      .hunt_restart_next(hunt_restart_next),
      .hunt_id(hunt_id),
      .hunt_id_valid(hunt_id_valid),
      .repair_event(repair_event),
      .rsp_dropped_count(glob_stat.rsp_dropped),
      .irq_event(lane_mgr_irq),
      .lm_status(lm_status),
      .lm_req_valid(lm_req_valid),
      .lm_req_ready(lm_req_ready),
      .lm_req(lm_req),
      .lm_rsp_valid(lm_rsp_valid),
      .lm_rsp_ready(lm_rsp_ready),
      .lm_rsp(lm_rsp)
  );

  // A lane whose repair is open or held counts as failed at the output
  assign failed_or_held = failed | hold_failed;

  // Deskew buffers
  logic [NUM_PHYS-1:0][CFG.P-1:0][SYM_W-1:0] rd_data;
  // The crossbar erases by the group's marker beat and each lane's good tag,
  // so the per-lane marker and sequence tags are read only by the deskew
  // unit's own checks.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PHYS-1:0] rd_marker;
  logic [NUM_PHYS-1:0][SEQ_W-1:0] rd_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PHYS-1:0] rd_good;
  logic [NUM_PHYS-1:0] skew_error;
  logic [NUM_PHYS-1:0][7:0] delay;
  logic group_up;
  logic marker_beat;
  logic [NUM_PHYS-1:0] align_drop;
  logic [NUM_PHYS-1:0] skew_event;
  logic group_down;

  ajr_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk(clk),
      .rst_n(rst_sync_n),
      .bond_en(glob_cfg.bond_en),
      .wr_valid(beat_valid),
      .wr_data(beat_data),
      .wr_marker(beat_marker),
      .wr_marker_good(beat_marker_good),
      .wr_seq(beat_seq),
      .wr_good(good_now),
      .lane_reset(soft_reset),
      .group_lanes(group_lanes),
      .rd_data(rd_data),
      .rd_marker(rd_marker),
      .rd_seq(rd_seq),
      .rd_good(rd_good),
      .aligned(aligned),
      .skew_error(skew_error),
      .delay(delay),
      .group_up(group_up),
      .marker_beat(marker_beat),
      .read_phase(glob_stat.read_phase),
      .expected_seq(glob_stat.expected_seq),
      .align_drop(align_drop),
      .skew_event(skew_event),
      .group_down(group_down)
  );

  // Crossbar and output stage
  logic [NUM_PHYS-1:0] erased_beat;

  ajr_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_sync_n),
      .map_active(map_active[CFG.NUM_LANES-1:0]),
      .lanes_active(lanes_active),
      .rd_data(rd_data),
      .rd_good(rd_good),
      .aligned(aligned),
      .good_now(good_now),
      .failed(failed_or_held),
      .marker_id(marker_id),
      .group_up(group_up),
      .marker_beat(marker_beat),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .erased_beat(erased_beat)
  );

  // Eye histogram
  // The histogram takes every lane's decisions one beat late, from registers here. A path from
  // the timing branch's registers across the lane's border into the histogram's lane select
  // missed synthesis's estimate of the border.
  logic [NUM_PHYS-1:0] eye_pd_valid;
  ajr_pd_pos_t [NUM_PHYS-1:0][CFG.K-1:0] eye_pd;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      eye_pd_valid <= '0;
    end else begin
      eye_pd_valid <= pd_valid;
    end
  end

  always_ff @(posedge clk) begin
    eye_pd <= pd;
  end

  ajr_eye_hist #(
      .CFG(CFG)
  ) u_eye_hist (
      .clk(clk),
      .rst_n(rst_sync_n),
      .start(glob_cfg.eye_start),
      .lane(glob_cfg.eye_lane),
      .window(glob_cfg.eye_window),
      .pd_valid(eye_pd_valid),
      .pd(eye_pd),
      .eye_bins(glob_stat.eye_bins),
      .busy(glob_stat.eye_busy),
      .done(glob_stat.eye_done)
  );

  // Good and failure flags of LANE_STATUS, and the MSE
  // These flags show the lane one cycle late, from registers here rather than in the lane. A
  // register in the lane that drove them straight across its border into the read data missed
  // synthesis's estimate of the border, which leaves such a register little of the beat. The
  // failure and its causes pass the same registers, so that each cause is set with the failure.
  // The MSE register shows the health monitor's MSE one cycle late for the same reason.
  logic [NUM_PHYS-1:0] good_status;
  logic [NUM_PHYS-1:0] failed_status;
  logic [NUM_PHYS-1:0] acq_failed_status;
  logic [NUM_PHYS-1:0] quality_timeout_status;
  logic [NUM_PHYS-1:0][MSE_W-1:0] mse_status;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      good_status <= '0;
      failed_status <= '0;
      acq_failed_status <= '0;
      quality_timeout_status <= '0;
      mse_status <= '0;
    end else begin
      good_status <= good_now;
      for (int p = 0; p < int'(NUM_PHYS); p++) begin
        failed_status[p] <= lane_core_stat[p].failed;
        acq_failed_status[p] <= lane_core_stat[p].acq_failed;
        quality_timeout_status[p] <= lane_core_stat[p].quality_timeout;
        mse_status[p] <= lane_core_stat[p].mse;
      end
    end
  end

  // Status into the register block
  assign glob_stat.map_active = map_active;
  assign glob_stat.lanes_active = lanes_active;
  assign glob_stat.group_up = group_up;
  assign glob_stat.freq = freq;
  assign glob_stat.freq_valid = freq_valid;
  assign glob_stat.master = master;
  assign glob_stat.master_valid = master_valid;

  always_comb begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      lane_stat[p] = lane_core_stat[p];
      lane_stat[p].good = good_status[p];
      lane_stat[p].failed = failed_status[p];
      lane_stat[p].acq_failed = acq_failed_status[p];
      lane_stat[p].quality_timeout = quality_timeout_status[p];
      lane_stat[p].mse = mse_status[p];
      lane_stat[p].aligned = aligned[p];
      lane_stat[p].skew_error = skew_error[p];
      lane_stat[p].reserved = reserved[p] || held[p];
      lane_stat[p].master = is_master[p];
      lane_stat[p].deskew_delay = delay[p];
      lane_stat[p].hunt_id = hunt_id[p];
      lane_stat[p].hunt_id_valid = hunt_id_valid[p];
      lane_event[p] = lane_core_event[p];
      lane_event[p].align_error = align_drop[p];
      lane_event[p].erased_beat = erased_beat[p];
      lane_event[p].repair = repair_event[p];
    end
  end

  // Interrupt causes
  logic eye_done_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      eye_done_q <= 1'b0;
    end else begin
      eye_done_q <= glob_stat.eye_done;
    end
  end

  always_comb begin
    irq_event = lane_mgr_irq;
    irq_event[IRQ_LANE_FAILED] = |failed_event;
    irq_event[IRQ_SKEW_ERR] = |skew_event;
    irq_event[IRQ_ALIGN_DROP] = |align_drop;
    irq_event[IRQ_LOCK_LOSS] = |lock_loss_event;
    irq_event[IRQ_EYE_DONE] = glob_stat.eye_done && !eye_done_q;
    irq_event[IRQ_GROUP_DOWN] = group_down;
    irq_event[IRQ_MASTER_CHANGE] = master_change;
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_status_checks
    // A failure cause shows only with the failure
    a_cause_with_failure :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        (acq_failed_status[p] || quality_timeout_status[p]) |-> failed_status[p]);

    // lm_status shows the lane's signal detect one cycle after LANE_STATUS
    a_signal_detect_on_lm_status :
    assert property (@(posedge clk) disable iff (!rst_sync_n) ##1 1'b1 |->
        lm_status[p].signal_detect == $past(
        lane_core_stat[p].signal_detect
    ));
  end
`endif

endmodule
