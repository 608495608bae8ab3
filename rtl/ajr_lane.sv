// One physical lane: front end, equalizer, timing branch, adaptation, detector, clock
// recovery, marker lock and health monitor. The lane delivers aligned symbol beats with their
// tags to the deskew buffer and its phase to the shared frequency unit. The good state that
// tags each beat combines clock lock, marker lock, the health monitor, the fast quality
// detector and the phase watch, so a lane event erases every beat written after it.
module ajr_lane #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // ADC and phase interpolator
    input  logic                                         adc_valid,
    input  logic [        CFG.P-1:0][ajr_pkg::ADC_W-1:0] adc_data,
    output logic [ajr_pkg::PI_W-1:0]                     pi_code,

    // Configuration, with the counter clear used by the register block alone
    /* verilator lint_off UNUSEDSIGNAL */
    input ajr_pkg::ajr_lane_cfg_t                      lane_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   [ajr_pkg::MSE_W-1:0] mse_thresh,
    input logic                   [               3:0] mse_window_log2,
    input logic                   [               7:0] burst_thresh,
    input logic                   [               3:0] bad_marker_thresh,
    input logic                   [               7:0] closed_thresh,
    input logic                   [               7:0] energy_limit,
    input logic                   [               7:0] excursion_limit,
    input logic                   [              15:0] acq_timeout,
    input logic                   [              15:0] quality_limit,

    // Frequency sharing
    input  logic signed [ ajr_pkg::STEP_W-1:0] freq,
    input  logic                               freq_valid,
    input  logic signed [ ajr_pkg::STEP_W-1:0] common_step,
    input  logic signed [ ajr_pkg::STEP_W-1:0] transfer,
    output logic signed [ ajr_pkg::STEP_W-1:0] step,
    output logic signed [ajr_pkg::INTEG_W-1:0] integrator,
    output logic                               tracking,
    output logic                               healthy,
    output logic                               watch_armed,

    // Lane manager
    input logic                          mapped,
    input logic                          hold_failed,
    input logic                          hunt_restart_next,
    input logic [ajr_pkg::LANE_ID_W-1:0] hunt_id,
    input logic                          hunt_id_valid,

    // Aligned beats to the deskew buffer
    output logic                                          beat_valid,
    output logic [         CFG.P-1:0][ajr_pkg::SYM_W-1:0] beat_data,
    output logic                                          beat_marker,
    output logic                                          beat_marker_good,
    output logic [ajr_pkg::SEQ_W-1:0]                     beat_seq,

    // Lane state
    output logic                                              good_now,
    output logic                                              marker_lock,
    output logic                     [ajr_pkg::LANE_ID_W-1:0] marker_id,
    output logic                                              cdr_lock,
    output logic                                              failed,
    output logic                                              failed_event,
    output logic                                              lock_loss_event,
    output logic                                              pd_valid,
    output ajr_pkg::ajr_pd_pos_t     [             CFG.K-1:0] pd,
    output ajr_pkg::ajr_lane_stat_t                           lane_stat,
    output ajr_pkg::ajr_lane_event_t                          lane_event,
    output logic                                              lane_reset
);

  import ajr_pkg::*;

  // Soft reset
  // The bit arrives late in the beat and fans out to every unit's synchronous reset, so it is
  // registered on entry. Each unit takes a copy of its own, the lane's own logic another, and the
  // deskew buffer and lane manager the port copy, so that every part of the block sees the lane's
  // soft reset in the same cycle. The keep stops synthesis from joining the copies again.
  localparam int unsigned RESET_FRONTEND = 0;
  localparam int unsigned RESET_FFE = 1;
  localparam int unsigned RESET_SLICER = 2;
  localparam int unsigned RESET_ADAPT = 3;
  localparam int unsigned RESET_MLSE = 4;
  localparam int unsigned RESET_CDR = 5;
  localparam int unsigned RESET_HEALTH = 6;
  localparam int unsigned RESET_WATCH = 7;
  localparam int unsigned RESET_MARKER = 8;
  localparam int unsigned RESET_LANE = 9;
  localparam int unsigned RESET_COPIES = 10;

  logic [RESET_COPIES-1:0] reset_copy;
  logic soft_reset;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_copy <= '0;
      lane_reset <= 1'b0;
    end else begin
      reset_copy <= {RESET_COPIES{lane_cfg.soft_reset}};
      lane_reset <= lane_cfg.soft_reset;
    end
  end

  assign soft_reset = reset_copy[RESET_LANE];

  // Settings registered at the lane boundary, so that no unit's path starts at the register
  // block. The bank handshake keeps its specified timing and is taken directly.
  // verilator lint_off UNUSEDSIGNAL
  ajr_lane_cfg_t setting;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setting <= '0;
    end else begin
      setting <= lane_cfg;
    end
  end

  // Health thresholds, registered in the same way. They reset to the register block's reset
  // values, so the monitor's first window after reset is the same as without the register.
  logic [MSE_W-1:0] mse_thresh_q;
  logic [3:0] mse_window_log2_q;
  logic [7:0] burst_thresh_q;
  logic [3:0] bad_marker_thresh_q;
  logic [7:0] closed_thresh_q;
  logic [7:0] energy_limit_q;
  logic [7:0] excursion_limit_q;
  logic [15:0] acq_timeout_q;
  logic [15:0] quality_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mse_thresh_q        <= MSE_THRESH_DEFAULT;
      mse_window_log2_q   <= MSE_WINDOW_LOG2_DEFAULT;
      burst_thresh_q      <= 8'(BURST_THRESH_DEFAULT);
      bad_marker_thresh_q <= BAD_MARKER_THRESH_DEFAULT;
      closed_thresh_q     <= CLOSED_THRESH_DEFAULT;
      energy_limit_q      <= ENERGY_LIMIT_DEFAULT;
      excursion_limit_q   <= ajr_excursion_limit_reset(CFG);
      acq_timeout_q       <= ACQ_TIMEOUT_DEFAULT;
      quality_limit_q     <= QUALITY_LIMIT_DEFAULT;
    end else begin
      mse_thresh_q        <= mse_thresh;
      mse_window_log2_q   <= mse_window_log2;
      burst_thresh_q      <= burst_thresh;
      bad_marker_thresh_q <= bad_marker_thresh;
      closed_thresh_q     <= closed_thresh;
      energy_limit_q      <= energy_limit;
      excursion_limit_q   <= excursion_limit;
      acq_timeout_q       <= acq_timeout;
      quality_limit_q     <= quality_limit;
    end
  end

  // Adaptation and training
  ajr_bank_t [1:0] banks;
  ajr_bank_t shadow;
  logic active_sel;
  logic swap_pending;
  ajr_train_e train_state;
  logic agc_run;
  logic cdr_run;
  logic agc_settled;
  logic pd_tag;

  // Front end
  logic fe_valid;
  logic [CFG.P-1:0][FE_W-1:0] fe_data;
  logic [GAIN_W-1:0] agc_gain;
  logic [GAIN_W-1:0] scale_factor;
  logic signed [OFFSET_W-1:0] scale_offset;
  logic [CFG.P-1:0] fe_sign;
  logic [3:0] agc_shift_run;

  // The AGC runs two shifts slower once the equalizer adapts. Its amplitude estimate over one
  // beat is noisy at small P, and a gain that wanders by a few percent moves the data eye.
  always_comb begin
    agc_shift_run = setting.agc_shift;
    if (train_state == TRAIN_ADAPT || train_state == TRAIN_TRACK) begin
      agc_shift_run = (setting.agc_shift > 4'd13) ? 4'd15 : setting.agc_shift + 4'd2;
    end
  end

  ajr_frontend #(
      .CFG(CFG)
  ) u_frontend (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_FRONTEND]),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .fe_offset(setting.fe_offset),
      .fe_gain_trim(setting.fe_gain_trim),
      .agc_run(agc_run),
      .agc_target(setting.agc_target),
      .agc_shift(agc_shift_run),
      .fe_valid(fe_valid),
      .fe_data(fe_data),
      .agc_gain(agc_gain),
      .scale_factor(scale_factor),
      .scale_offset(scale_offset),
      .agc_settled(agc_settled)
  );

  for (genvar k = 0; k < CFG.P; k++) begin : g_fe_sign
    assign fe_sign[k] = fe_data[k][FE_W-1];
  end

  // Equalizer
  logic eq_valid;
  logic [CFG.P-1:0][EQ_W-1:0] eq_data;
  logic eq_tag;

  ajr_ffe #(
      .CFG(CFG)
  ) u_ffe (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_FFE]),
      .in_valid(fe_valid),
      .in_data(fe_data),
      .active_sel(active_sel),
      .banks(banks),
      .out_valid(eq_valid),
      .out_data(eq_data),
      .out_tag(eq_tag)
  );

  // Timing branch
  ajr_slicer #(
      .CFG(CFG)
  ) u_slicer (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_SLICER]),
      .in_valid(adc_valid),
      .in_data(adc_data),
      .in_sign(fe_sign),
      .scale_factor(scale_factor),
      .scale_offset(scale_offset),
      .active_sel(active_sel),
      .banks(banks),
      .pd_valid(pd_valid),
      .pd_tag(pd_tag),
      .pd(pd)
  );

  ajr_adapt #(
      .CFG(CFG)
  ) u_adapt (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_ADAPT]),
      .lms_en(setting.lms_en),
      .level_adapt_en(setting.level_adapt_en),
      .lms_shift(setting.lms_shift),
      .swap_interval(setting.swap_interval),
      .train_en(setting.train_en),
      .agc_en(setting.agc_en),
      .cdr_en(setting.cdr_en),
      .bank_sw_own(lane_cfg.bank_sw_own),
      .bank_commit(lane_cfg.bank_commit),
      .bank_wr(lane_cfg.bank_wr),
      .pd_valid(pd_valid),
      .pd_tag(pd_tag),
      .pd(pd),
      .agc_settled(agc_settled),
      .cdr_lock(cdr_lock),
      .banks(banks),
      .active_sel(active_sel),
      .swap_pending(swap_pending),
      .shadow(shadow),
      .train_state(train_state),
      .agc_run(agc_run),
      .cdr_run(cdr_run)
  );

  // Sequence detector
  logic det_valid;
  logic [CFG.P-1:0][SYM_W-1:0] det_data;

  ajr_mlse #(
      .CFG(CFG)
  ) u_mlse (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_MLSE]),
      .in_valid(eq_valid),
      .in_data(eq_data),
      .in_tag(eq_tag),
      .banks(banks),
      .out_valid(det_valid),
      .out_data(det_data)
  );

  // Registered signal detect
  // Every use of the ADC's valid as signal detect takes it from this register: clock recovery,
  // the health monitor, the lane's health, the forced unlock and the status. The valid arrives
  // with the full input delay, the health reaches frequency sharing in the same beat, and in
  // clock recovery the valid starts the loop's sums.
  logic signal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signal_q <= 1'b0;
    end else begin
      signal_q <= adc_valid;
    end
  end

  // Clock recovery
  logic signed [ERR_W+4+$clog2(CFG.K):0] detector;

  ajr_cdr #(
      .CFG(CFG)
  ) u_cdr (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_CDR]),
      .cdr_run(cdr_run),
      .signal_detect(signal_q),
      .kp_shift(setting.cdr_kp_shift),
      .ki_shift(setting.cdr_ki_shift),
      .lock_thresh(setting.cdr_lock_thresh),
      .pd_valid(pd_valid),
      .pd(pd),
      .freq(freq),
      .freq_valid(freq_valid),
      .common_step(common_step),
      .transfer(transfer),
      .pi_code(pi_code),
      .step(step),
      .integrator(integrator),
      .tracking(tracking),
      .cdr_lock(cdr_lock),
      .detector(detector)
  );

  // Health monitor
  logic marker_lock_next;
  logic good_marker;
  logic crc_error;
  logic id_mismatch;
  logic quality_ok;
  logic quality_restart;
  logic quality_hold;
  logic quality_alarm;
  logic acq_failed;
  logic quality_timeout;
  logic [MSE_W-1:0] mse;
  logic bad_marker;

  ajr_health #(
      .CFG(CFG)
  ) u_health (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_HEALTH]),
      .pd_valid(pd_valid),
      .pd(pd),
      .detector(detector),
      .signal_detect(signal_q),
      .cdr_lock(cdr_lock),
      .marker_lock(marker_lock),
      .marker_lock_next(marker_lock_next),
      .good_marker(good_marker),
      .bad_marker(bad_marker),
      .good(good_now),
      .mapped(mapped),
      .hold_failed(hold_failed),
      .mse_thresh(mse_thresh_q),
      .mse_window_log2(mse_window_log2_q),
      .burst_thresh(burst_thresh_q),
      .bad_marker_thresh(bad_marker_thresh_q),
      .closed_thresh(closed_thresh_q),
      .energy_limit(energy_limit_q),
      .excursion_limit(excursion_limit_q),
      .acq_timeout(acq_timeout_q),
      .quality_limit(quality_limit_q),
      .mse(mse),
      .quality_ok(quality_ok),
      .quality_restart(quality_restart),
      .quality_hold(quality_hold),
      .quality_alarm(quality_alarm),
      .failed(failed),
      .failed_event(failed_event),
      .acq_failed(acq_failed),
      .quality_timeout(quality_timeout)
  );

  // Phase watch
  logic phase_alarm;
  logic phase_alarm_held;
  logic position_confirmed;

  ajr_phase_watch #(
      .CFG(CFG)
  ) u_phase_watch (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_WATCH]),
      .tracking(tracking),
      .cdr_lock(cdr_lock),
      .step(step),
      .common_step(common_step),
      .good_marker(good_marker),
      // The held alarm ends in the cycle the lock shows, so the lane is good at its confirming
      // marker and joins the group there rather than one marker period later
      .marker_lock(marker_lock_next),
      .armed(watch_armed),
      .confirmed(position_confirmed),
      .alarm(phase_alarm),
      .alarm_held(phase_alarm_held)
  );

  // Marker lock and alignment
  // The lane manager hands over the next value of its hunt restart, which is registered here, so
  // that only a register reads it past the lane's border. The register holds the lane manager's
  // own bit of the same cycle.
  logic force_unlock;
  logic hunt_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hunt_restart <= 1'b0;
    end else begin
      hunt_restart <= hunt_restart_next;
    end
  end

  // A quality drop that puts the lane in quality hold keeps the lock
  assign force_unlock = soft_reset || !signal_q || quality_restart || phase_alarm;

  ajr_marker #(
      .CFG(CFG)
  ) u_marker (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(reset_copy[RESET_MARKER]),
      .in_valid(det_valid),
      .in_data(det_data),
      .force_unlock(force_unlock),
      .hunt_restart(hunt_restart),
      .hunt_id(hunt_id),
      .hunt_id_valid(hunt_id_valid),
      .out_valid(beat_valid),
      .out_data(beat_data),
      .out_marker(beat_marker),
      .out_marker_good(beat_marker_good),
      .out_seq(beat_seq),
      .locked(marker_lock),
      .locked_next(marker_lock_next),
      .marker_id(marker_id),
      .good_marker(good_marker),
      .bad_marker(bad_marker),
      .crc_error(crc_error),
      .lock_loss(lock_loss_event),
      .id_mismatch(id_mismatch)
  );

  // Lane good state
  // A lane that the fast quality detector took down does not lead the common phase again
  // before it has relocked or left quality hold, so a master whose input dies hands over at once
  logic lane_up;

  assign lane_up = cdr_lock && !failed && !soft_reset && signal_q;
  assign healthy = lane_up && !quality_alarm && !quality_hold;
  // A lane that lost its CDR lock may have walked, so it stays erased until a good marker at its
  // locked position after the lock rose again, even when it is still marker-locked. The quality
  // alarm is left out here because it ends a cycle after the marker that ends quality hold, which
  // must be written good.
  assign good_now = lane_up && marker_lock && quality_ok && !quality_hold && !phase_alarm_held &&
      !hold_failed && position_confirmed;

  // Status and counted events
  always_comb begin
    lane_stat = '0;
    lane_stat.signal_detect = signal_q;
    lane_stat.cdr_lock = cdr_lock;
    lane_stat.marker_lock = marker_lock;
    lane_stat.marker_id = marker_id;
    lane_stat.failed = failed;
    lane_stat.train_state = train_state;
    lane_stat.agc_gain = agc_gain;
    lane_stat.pi_code = pi_code;
    lane_stat.integrator = integrator;
    lane_stat.active_sel = active_sel;
    lane_stat.swap_pending = swap_pending;
    lane_stat.shadow = shadow;
    lane_stat.active = banks[active_sel];
    lane_stat.mse = mse;
    lane_stat.phase_alarm = phase_alarm_held;
    lane_stat.quality_alarm = quality_alarm;
    lane_stat.acq_failed = acq_failed;
    lane_stat.quality_timeout = quality_timeout;
  end

  always_comb begin
    lane_event = '0;
    lane_event.bad_marker = bad_marker || id_mismatch;
    lane_event.crc_error = crc_error;
    lane_event.lock_loss = lock_loss_event;
  end

`ifndef SYNTHESIS
  // Every copy of the soft reset holds the bit of the cycle before
  property p_reset_copies_equal;
    @(posedge clk) disable iff (!rst_n) reset_copy == {RESET_COPIES{lane_reset}};
  endproperty
  assert property (p_reset_copies_equal);

  property p_reset_follows_bit;
    @(posedge clk) disable iff (!rst_n) ##1 1'b1 |-> lane_reset == $past(
        lane_cfg.soft_reset
    );
  endproperty
  assert property (p_reset_follows_bit);

  // Good beats only from a locked, healthy lane
  property p_good_needs_lock;
    @(posedge clk) disable iff (!rst_n) good_now |-> marker_lock && cdr_lock && !failed;
  endproperty
  assert property (p_good_needs_lock);

  // A phase alarm or a quality drop lowers the good state in its own cycle
  property p_alarm_lowers_good;
    @(posedge clk) disable iff (!rst_n) (phase_alarm || !quality_ok) |-> !good_now;
  endproperty
  assert property (p_alarm_lowers_good);

  // A lane in quality hold is neither good nor a master candidate
  property p_hold_lowers_good;
    @(posedge clk) disable iff (!rst_n) quality_hold |-> !good_now && !healthy;
  endproperty
  assert property (p_hold_lowers_good);

  // Clock recovery takes signal detect from a register, so it stops tracking two cycles after
  // the ADC's valid falls
  property p_signal_loss_stops_tracking;
    @(posedge clk) disable iff (!rst_n) !adc_valid |-> ##2 !tracking;
  endproperty
  assert property (p_signal_loss_stops_tracking);

  // Good marker and bad marker never in one beat
  property p_marker_verdict_exclusive;
    @(posedge clk) disable iff (!rst_n) !(good_marker && bad_marker);
  endproperty
  assert property (p_marker_verdict_exclusive);

  // Good only after a marker at the locked position taken since the CDR lock last rose
  logic marker_since_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_since_lock <= 1'b0;
    end else if (soft_reset || !cdr_lock) begin
      marker_since_lock <= 1'b0;
    end else if (good_marker && marker_lock) begin
      marker_since_lock <= 1'b1;
    end
  end

  property p_good_after_relock_marker;
    @(posedge clk) disable iff (!rst_n)
    good_now |-> marker_since_lock || (good_marker && marker_lock);
  endproperty
  assert property (p_good_after_relock_marker);

  // Bank swap next to a marker. The swap flips active_sel at the edge that takes in the first ADC
  // word of the new bank. A marker beat of the locked lane leaves the marker unit MARKER_BACK
  // beats after the word that holds the marker's first symbol, or one beat more when the marker
  // starts within the equalizer's and the detector's look-back of the word's start.
  localparam int unsigned MARKER_BACK = FFE_LATENCY + ajr_mlse_latency(CFG) + 4;
  localparam int unsigned LOOK_BACK = CFG.NUM_PRE + CFG.MLSE_OVERLAP;

  logic active_sel_q;
  logic swap_word_last;
  logic [MARKER_BACK:0] swap_history;
  int unsigned marker_back;
  logic swap_word_before_marker;
  logic swap_on_marker_word;
  logic swap_word_after_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_sel_q <= 1'b0;
      swap_history <= '0;
    end else begin
      active_sel_q <= active_sel;
      swap_history <= {swap_history[MARKER_BACK-1:0], swap_word_last};
    end
  end

  // swap_word_last: the word of the previous cycle was the first of a new bank, and
  // swap_history[i] the same for the word i + 2 cycles back
  assign swap_word_last = active_sel != active_sel_q;
  assign marker_back = MARKER_BACK + ((32'(u_marker.offset) < LOOK_BACK) ? 1 : 0);
  assign swap_word_before_marker = swap_history[marker_back-1];
  assign swap_on_marker_word = swap_history[marker_back-2];
  assign swap_word_after_marker = swap_history[marker_back-3];

  c_swap_word_before_marker :
  cover property (@(posedge clk) disable iff (!rst_n) beat_marker && swap_word_before_marker);

  c_swap_on_marker_word :
  cover property (@(posedge clk) disable iff (!rst_n) beat_marker && swap_on_marker_word);

  c_swap_word_after_marker :
  cover property (@(posedge clk) disable iff (!rst_n) beat_marker && swap_word_after_marker);
`endif

endmodule
