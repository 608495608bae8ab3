// One lane's timing branch for the timing-loop harness: front end, adaptation, slicer and
// clock recovery, with flat ports
module tb_timing_dut
  import ajr_pkg::*;
#(
    parameter int unsigned SYMBOLS = 160,
    parameter int unsigned TAPS = 12,
    localparam ajr_cfg_t CFG = ajr_cfg_small(8, SYMBOLS, TAPS)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                         adc_valid,
    input logic [ CFG.P-1:0][ADC_W-1:0] adc_data,
    input logic [TRIM_W-1:0]            fe_gain_trim,
    input logic [       7:0]            agc_target,
    input logic [       3:0]            agc_shift,

    input logic       train_en,
    input logic       agc_en,
    input logic       cdr_en,
    input logic       lms_en,
    input logic       level_adapt_en,
    input logic [3:0] lms_shift,
    input logic [3:0] kp_shift,
    input logic [3:0] ki_shift,
    input logic [7:0] lock_thresh,

    input logic        bank_wr_valid,
    input logic [ 1:0] bank_wr_kind,
    input logic [ 3:0] bank_wr_index,
    input logic [31:0] bank_wr_data,
    input logic        bank_commit,

    input logic signed [STEP_W-1:0] freq,
    input logic                     freq_valid,
    input logic signed [STEP_W-1:0] common_step,
    input logic signed [STEP_W-1:0] transfer,

    output logic        [    PI_W-1:0]            pi_code,
    output logic signed [  STEP_W-1:0]            step,
    output logic signed [ INTEG_W-1:0]            integrator,
    output logic                                  tracking,
    output logic                                  cdr_lock,
    output logic        [         2:0]            train_state,
    output logic        [  GAIN_W-1:0]            agc_gain,
    output logic                                  agc_settled,
    output logic                                  active_sel,
    output logic                                  swap_pending,
    output logic        [MAX_TAPS-1:0][TAP_W-1:0] active_taps,
    output logic        [        31:0]            build_p,
    output logic        [        31:0]            build_k,
    output logic                                  pd_sum_valid,
    output logic signed [        31:0]            pd_sum,
    output logic signed [        31:0]            pd_post,
    output logic signed [        31:0]            pd_pre,
    output logic        [        31:0]            err_square,
    output logic        [        31:0]            err_clipped
);

  assign build_p = CFG.P;
  assign build_k = CFG.K;

  // Front end
  logic fe_valid;
  logic [CFG.P-1:0][FE_W-1:0] fe_data;
  logic [GAIN_W-1:0] scale_factor;
  logic signed [OFFSET_W-1:0] scale_offset;
  logic [CFG.P-1:0] fe_sign;
  logic agc_run;

  ajr_frontend #(
      .CFG(CFG)
  ) u_frontend (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .fe_offset('0),
      .fe_gain_trim(fe_gain_trim),
      .agc_run(agc_run),
      .agc_target(agc_target),
      .agc_shift(agc_shift),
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

  // Banks and training
  ajr_bank_wr_t bank_wr;
  ajr_bank_t [1:0] banks;
  ajr_bank_t shadow;
  ajr_train_e train;
  logic cdr_run;
  logic pd_valid;
  logic pd_tag;
  ajr_pd_pos_t [CFG.K-1:0] pd;

  assign bank_wr.valid = bank_wr_valid;
  assign bank_wr.kind  = ajr_bank_wr_kind_e'(bank_wr_kind);
  assign bank_wr.index = bank_wr_index;
  assign bank_wr.data  = bank_wr_data;
  assign train_state   = train;
  assign active_taps   = banks[active_sel].taps;

  ajr_adapt #(
      .CFG(CFG)
  ) u_adapt (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .lms_en(lms_en),
      .level_adapt_en(level_adapt_en),
      .lms_shift(lms_shift),
      .swap_interval(16'd256),
      .train_en(train_en),
      .agc_en(agc_en),
      .cdr_en(cdr_en),
      .bank_sw_own(1'b0),
      .bank_commit(bank_commit),
      .bank_wr(bank_wr),
      .pd_valid(pd_valid),
      .pd_tag(pd_tag),
      .pd(pd),
      .agc_settled(agc_settled),
      .cdr_lock(cdr_lock),
      .banks(banks),
      .active_sel(active_sel),
      .swap_pending(swap_pending),
      .shadow(shadow),
      .train_state(train),
      .agc_run(agc_run),
      .cdr_run(cdr_run)
  );

  // Timing branch
  ajr_slicer #(
      .CFG(CFG)
  ) u_slicer (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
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

  // Detector sum for the S-curve, summed here from the positions rather than read from clock
  // recovery, so that the measurement does not depend on the unit's own sum
  function automatic int level_value(logic [1:0] level);
    return 2 * int'(level) - 3;
  endfunction

  // The two halves: the post-cursor term err·v(d') and the pre-cursor term -err'·v(d)
  always_comb begin
    pd_post = '0;
    pd_pre  = '0;
    for (int k = 0; k < CFG.K; k++) begin
      pd_post += int'(pd[k].err) * level_value(pd[k].level_prev);
      pd_pre -= int'(pd[k].err_prev) * level_value(pd[k].level);
    end
  end

  assign pd_sum = pd_post + pd_pre;

  // Squared errors of the beat as the quality checks take them: the position's own error
  // squared and held at 256, and both errors clipped at 16 before squaring
  function automatic int clipped_square(logic signed [ERR_W-1:0] err);
    int magnitude;
    magnitude = (err < 0) ? -int'(err) : int'(err);
    if (magnitude > 16) magnitude = 16;
    return magnitude * magnitude;
  endfunction

  always_comb begin
    err_square  = '0;
    err_clipped = '0;
    for (int k = 0; k < CFG.K; k++) begin
      int square;
      square = int'(pd[k].err) * int'(pd[k].err);
      err_square += (square > 256) ? 256 : square;
      err_clipped += clipped_square(pd[k].err) + clipped_square(pd[k].err_prev);
    end
  end

  assign pd_sum_valid = pd_valid;

  // Clock recovery
  ajr_cdr #(
      .CFG(CFG)
  ) u_cdr (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .cdr_run(cdr_run),
      .signal_detect(adc_valid),
      .kp_shift(kp_shift),
      .ki_shift(ki_shift),
      .lock_thresh(lock_thresh),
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
      .cdr_lock(cdr_lock)
  );

endmodule
