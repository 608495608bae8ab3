// One physical lane with the shared frequency unit, flat ports for the lane harness
// The register words are taken whole and only their fields are used
/* verilator lint_off UNUSEDSIGNAL */
module tb_lane_dut
  import ajr_pkg::*;
#(
    parameter int unsigned SYMBOLS = 32,
    parameter int unsigned TAPS = 8,
    localparam ajr_cfg_t CFG = ajr_cfg_small(1, SYMBOLS, TAPS),
    localparam int unsigned NUM_PHYS = ajr_num_phys(CFG)
) (
    input logic clk,
    input logic rst_n,

    // ADC and phase interpolator
    input  logic                        adc_valid,
    input  logic [CFG.P-1:0][ADC_W-1:0] adc_data,
    output logic [ PI_W-1:0]            pi_code,

    // Lane registers
    input logic [         5:0] lane_ctrl,
    input logic [OFFSET_W-1:0] fe_offset,
    input logic [  TRIM_W-1:0] fe_trim,
    input logic [        11:0] agc_cfg,
    input logic [        23:0] cdr_cfg,
    input logic [        31:0] adapt_cfg,
    input logic                bank_sw_own,
    input logic                bank_commit,
    input logic                bank_wr_valid,
    input logic [         1:0] bank_wr_kind,
    input logic [         3:0] bank_wr_index,
    input logic [        31:0] bank_wr_data,

    // Global registers
    input logic [MSE_W-1:0] health_mse,
    input logic [     31:0] health_cfg,
    input logic [     15:0] health_energy,
    input logic [     15:0] quality_limit,
    input logic             freq_share_en,
    input logic [     31:0] freq_ctrl,

    // Lane manager
    input logic                 hunt_restart_next,
    input logic [LANE_ID_W-1:0] hunt_id,
    input logic                 hunt_id_valid,

    // Aligned beats
    output logic                        beat_valid,
    output logic [CFG.P-1:0][SYM_W-1:0] beat_data,
    output logic                        beat_marker,
    output logic [SEQ_W-1:0]            beat_seq,
    output logic                        beat_good,

    // Lane state
    output logic                                      cdr_lock,
    output logic                                      marker_lock,
    output logic        [ LANE_ID_W-1:0]              marker_id,
    output logic                                      failed,
    output logic                                      quality_timeout,
    output logic                                      good_now,
    output logic                                      quality_ok,
    output logic        [     MSE_W-1:0]              mse,
    output logic        [           2:0]              train_state,
    output logic        [    GAIN_W-1:0]              agc_gain,
    output logic                                      agc_settled,
    output logic                                      swap_pending,
    output logic                                      active_sel,
    output logic                                      tracking,
    output logic signed [   INTEG_W-1:0]              integrator,
    output logic signed [    STEP_W-1:0]              freq,
    output logic                                      freq_valid,
    output logic                                      master_valid,
    output logic        [  MAX_TAPS-1:0][  TAP_W-1:0] active_taps,
    output logic        [NUM_LEVELS-1:0][LEVEL_W-1:0] active_levels,

    // Datapath taps for the checks
    output logic                        eq_valid,
    output logic [CFG.P-1:0][ EQ_W-1:0] eq_data,
    output logic                        det_valid,
    output logic [CFG.P-1:0][SYM_W-1:0] det_data,
    output logic [     31:0]            build_p,
    output logic [     31:0]            build_taps,
    output logic [     31:0]            build_pre,
    output logic [     31:0]            build_mlse_block,
    output logic [     31:0]            build_mlse_overlap,
    output logic [     31:0]            build_acs_per_stage
);

  assign build_p = CFG.P;
  assign build_taps = CFG.NUM_TAPS;
  assign build_pre = CFG.NUM_PRE;
  assign build_mlse_block = CFG.MLSE_BLOCK;
  assign build_mlse_overlap = CFG.MLSE_OVERLAP;
  assign build_acs_per_stage = CFG.ACS_PER_STAGE;

  // Register fields as the register block hands them over
  ajr_lane_cfg_t lane_cfg;

  always_comb begin
    lane_cfg = '0;
    lane_cfg.soft_reset = lane_ctrl[0];
    lane_cfg.agc_en = lane_ctrl[1];
    lane_cfg.cdr_en = lane_ctrl[2];
    lane_cfg.lms_en = lane_ctrl[3];
    lane_cfg.level_adapt_en = lane_ctrl[4];
    lane_cfg.train_en = lane_ctrl[5];
    lane_cfg.fe_offset = fe_offset;
    lane_cfg.fe_gain_trim = fe_trim;
    lane_cfg.agc_target = agc_cfg[7:0];
    lane_cfg.agc_shift = agc_cfg[11:8];
    lane_cfg.cdr_kp_shift = cdr_cfg[3:0];
    lane_cfg.cdr_ki_shift = cdr_cfg[11:8];
    lane_cfg.cdr_lock_thresh = cdr_cfg[23:16];
    lane_cfg.lms_shift = adapt_cfg[3:0];
    lane_cfg.swap_interval = adapt_cfg[31:16];
    lane_cfg.bank_sw_own = bank_sw_own;
    lane_cfg.bank_commit = bank_commit;
    lane_cfg.bank_wr.valid = bank_wr_valid;
    lane_cfg.bank_wr.kind = ajr_bank_wr_kind_e'(bank_wr_kind);
    lane_cfg.bank_wr.index = bank_wr_index;
    lane_cfg.bank_wr.data = bank_wr_data;
  end

  // Lane under test
  logic signed [STEP_W-1:0] common_step;
  logic signed [STEP_W-1:0] transfer;
  logic signed [STEP_W-1:0] step;
  logic healthy;
  logic failed_event;
  logic lock_loss_event;
  logic pd_valid;
  ajr_pd_pos_t [CFG.K-1:0] pd;
  ajr_lane_stat_t lane_stat;
  ajr_lane_event_t lane_event;

  // The lane's one good state tags every written beat
  assign beat_good = good_now;

  ajr_lane #(
      .CFG(CFG)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .pi_code(pi_code),
      .lane_cfg(lane_cfg),
      .mse_thresh(health_mse),
      .mse_window_log2(health_cfg[3:0]),
      .burst_thresh({4'd0, health_cfg[11:8]}),
      .bad_marker_thresh(health_cfg[19:16]),
      .closed_thresh(health_cfg[31:24]),
      .energy_limit(health_energy[7:0]),
      .excursion_limit(health_energy[15:8]),
      .acq_timeout(ACQ_TIMEOUT_DEFAULT),
      .quality_limit(quality_limit),
      .freq(freq),
      .freq_valid(freq_valid),
      .common_step(common_step),
      .transfer(transfer),
      .step(step),
      .integrator(integrator),
      .tracking(tracking),
      .healthy(healthy),
      .mapped(1'b1),
      .hold_failed(1'b0),
      .hunt_restart_next(hunt_restart_next),
      .hunt_id(hunt_id),
      .hunt_id_valid(hunt_id_valid),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .beat_marker(beat_marker),
      .beat_seq(beat_seq),
      .good_now(good_now),
      .marker_lock(marker_lock),
      .marker_id(marker_id),
      .cdr_lock(cdr_lock),
      .failed(failed),
      .failed_event(failed_event),
      .lock_loss_event(lock_loss_event),
      .pd_valid(pd_valid),
      .pd(pd),
      .lane_stat(lane_stat),
      .lane_event(lane_event)
  );

  assign train_state = lane_stat.train_state;
  assign agc_gain = lane_stat.agc_gain;
  assign swap_pending = lane_stat.swap_pending;
  assign active_sel = lane_stat.active_sel;
  assign mse = lane_stat.mse;
  assign quality_timeout = lane_stat.quality_timeout;
  assign active_taps = lane_stat.active.taps;
  assign active_levels = lane_stat.active.levels;

  // Internal taps, read only
  assign agc_settled = u_lane.agc_settled;
  assign quality_ok = u_lane.quality_ok;
  assign eq_valid = u_lane.eq_valid;
  assign eq_data = u_lane.eq_data;
  assign det_valid = u_lane.det_valid;
  assign det_data = u_lane.det_data;

  // Shared frequency unit, with the other physical lanes dark
  logic [NUM_PHYS-1:0] all_healthy;
  logic [NUM_PHYS-1:0] all_tracking;
  logic signed [NUM_PHYS-1:0][INTEG_W-1:0] all_integrator;
  logic signed [NUM_PHYS-1:0][STEP_W-1:0] all_step;
  logic [PHYS_W-1:0] master;
  logic master_change;
  logic [PI_W-1:0] ref_pi_code;

  always_comb begin
    all_healthy = '0;
    all_tracking = '0;
    all_integrator = '0;
    all_step = '0;
    all_healthy[0] = healthy;
    all_tracking[0] = tracking;
    all_integrator[0] = integrator;
    all_step[0] = step;
  end

  ajr_freq_share #(
      .CFG(CFG)
  ) u_freq_share (
      .clk(clk),
      .rst_n(rst_n),
      .enable(freq_share_en),
      .pref_master(freq_ctrl[3:0]),
      .transfer_shift(freq_ctrl[11:8]),
      .healthy(all_healthy),
      .tracking(all_tracking),
      .integrator(all_integrator),
      .step(all_step),
      .freq(freq),
      .freq_valid(freq_valid),
      .transfer(transfer),
      .common_step(common_step),
      .master(master),
      .master_valid(master_valid),
      .master_change(master_change),
      .ref_pi_code(ref_pi_code)
  );

endmodule
/* verilator lint_on UNUSEDSIGNAL */
