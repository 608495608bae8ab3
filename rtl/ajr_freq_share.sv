// Common frequency estimate and master election.
// An elected master lane moves a clamped share of its integrator into F every
// beat, and we hand the same amount to every tracking lane to subtract, so no
// lane's total frequency moves. The transfer leaves this unit from a register
// that F also adds, and its gate is decided a beat ahead from the next master
// and this beat's health, so the transfer stops one beat after the master's
// health drops and resumes from the new master after a settle delay. The common
// step (the master's step, or without a master the step of the lowest tracking
// lane that has taken a good marker, or F when no lane tracks) also drives the
// reference phase accumulator. Every lane reads F, its valid, the transfer and
// the common step from copies of these registers of its own.
module ajr_freq_share #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG)
) (
    input logic clk,
    input logic rst_n,

    input logic                       enable,
    input logic [ajr_pkg::PHYS_W-1:0] pref_master,
    input logic [                3:0] transfer_shift,

    input logic        [NUM_PHYS-1:0]                       healthy,
    input logic        [NUM_PHYS-1:0]                       tracking,
    input logic signed [NUM_PHYS-1:0][ajr_pkg::INTEG_W-1:0] integrator,
    input logic signed [NUM_PHYS-1:0][ ajr_pkg::STEP_W-1:0] step,
    input logic        [NUM_PHYS-1:0]                       watch_armed,

    output logic signed [ajr_pkg::STEP_W-1:0] freq,
    output logic                              freq_valid,
    output logic signed [ajr_pkg::STEP_W-1:0] transfer,
    output logic signed [ajr_pkg::STEP_W-1:0] common_step,
    output logic        [ajr_pkg::PHYS_W-1:0] master,
    output logic                              master_valid,
    output logic                              master_change,
    output logic        [  ajr_pkg::PI_W-1:0] ref_pi_code,

    output logic signed [NUM_PHYS-1:0][ajr_pkg::STEP_W-1:0] lane_freq,
    output logic        [NUM_PHYS-1:0]                      lane_freq_valid,
    output logic signed [NUM_PHYS-1:0][ajr_pkg::STEP_W-1:0] lane_transfer,
    output logic signed [NUM_PHYS-1:0][ajr_pkg::STEP_W-1:0] lane_common_step
);

  import ajr_pkg::*;

  // Lane vectors padded to every index value, so no dynamic read passes the end
  localparam int unsigned SLOTS = 1 << PHYS_W;

  logic [SLOTS-1:0] candidate_all;
  logic signed [SLOTS-1:0][INTEG_W-1:0] integrator_all;
  logic signed [SLOTS-1:0][STEP_W-1:0] step_all;

  always_comb begin
    integrator_all = '0;
    integrator_all[NUM_PHYS-1:0] = integrator;
    step_all = '0;
    step_all[NUM_PHYS-1:0] = step;
  end

  localparam int unsigned SETTLE_BEATS = 64;
  localparam int unsigned IDLE_BEATS = 8192;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_BEATS);
  localparam int unsigned IDLE_W = $clog2(IDLE_BEATS);

  // 1/256 code per beat, and 4 codes
  localparam logic signed [STEP_W-1:0] TRANSFER_LIMIT = STEP_W'(1 << (STEP_FRAC - 8));
  localparam logic signed [STEP_W-1:0] STEP_LIMIT = STEP_W'(4 << STEP_FRAC);

  // F may take one more transfer of either sign before the one being formed
  // lands, so a transfer towards the limit is held within two of it
  localparam logic signed [STEP_W-1:0] FREQ_GUARD = STEP_LIMIT - 2 * TRANSFER_LIMIT;

  // Election

  logic [NUM_PHYS-1:0] candidate;
  logic                keep;
  logic                pref_ok;
  logic                lowest_valid;
  logic [  PHYS_W-1:0] lowest;
  logic                next_valid;
  logic [  PHYS_W-1:0] next_master;
  logic                changed;

  assign candidate = healthy & tracking;
  assign candidate_all = SLOTS'(candidate);
  assign keep = master_valid && candidate_all[master];
  assign pref_ok = (32'(pref_master) < NUM_PHYS) && candidate_all[pref_master];

  always_comb begin
    lowest_valid = 1'b0;
    lowest = '0;
    for (int p = NUM_PHYS - 1; p >= 0; p--) begin
      if (candidate[p]) begin
        lowest_valid = 1'b1;
        lowest = PHYS_W'(p);
      end
    end
  end

  always_comb begin
    if (keep) begin
      next_valid  = 1'b1;
      next_master = master;
    end else if (pref_ok) begin
      next_valid  = 1'b1;
      next_master = pref_master;
    end else begin
      next_valid  = lowest_valid;
      next_master = lowest_valid ? lowest : '0;
    end
  end

  assign changed = (next_valid != master_valid) || (next_master != master);

  logic [SETTLE_W-1:0] settle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master        <= '0;
      master_valid  <= 1'b0;
      master_change <= 1'b0;
      settle        <= '0;
    end else begin
      master        <= next_master;
      master_valid  <= next_valid;
      master_change <= changed;
      if (changed) begin
        settle <= SETTLE_W'(SETTLE_BEATS - 1);
      end else if (settle != '0) begin
        settle <= settle - SETTLE_W'(1);
      end
    end
  end

  // Transfer formed from the master's integrator a beat ahead

  logic signed [INTEG_W-1:0] master_integ;
  logic signed [INTEG_W-1:0] share;
  logic signed [ STEP_W-1:0] share_clamped;
  logic                      gate_next;
  logic                      gate;

  assign master_integ = integrator_all[master];
  assign share = master_integ >>> transfer_shift;

  always_comb begin
    if (share > INTEG_W'(TRANSFER_LIMIT)) begin
      share_clamped = TRANSFER_LIMIT;
    end else if (share < -INTEG_W'(TRANSFER_LIMIT)) begin
      share_clamped = -TRANSFER_LIMIT;
    end else begin
      share_clamped = STEP_W'(share);
    end
    if ((share_clamped > 0 && freq > FREQ_GUARD) || (share_clamped < 0 && freq < -FREQ_GUARD)) begin
      share_clamped = '0;
    end
  end

  // Gate of the next beat: the master of the next beat is a candidate now, and its settle
  // count will have run out. The election only names candidates, so next_valid covers health.
  assign gate_next = enable && next_valid && !changed && (settle <= SETTLE_W'(1));

  logic signed [STEP_W-1:0] transfer_next;

  assign transfer_next = gate_next ? share_clamped : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate     <= 1'b0;
      transfer <= '0;
    end else begin
      gate     <= gate_next;
      transfer <= transfer_next;
    end
  end

  // Common frequency

  logic [IDLE_W:0] idle_count;
  logic            all_dark;
  logic            expire;

  assign all_dark = !(|healthy);
  assign expire   = all_dark && (idle_count == (IDLE_W + 1)'(IDLE_BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (!all_dark) begin
      idle_count <= '0;
    end else if (idle_count != (IDLE_W + 1)'(IDLE_BEATS)) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  logic signed [STEP_W-1:0] freq_next;
  logic                     freq_valid_next;

  always_comb begin
    freq_next = freq;
    freq_valid_next = freq_valid;
    if (expire) begin
      freq_next = '0;
      freq_valid_next = 1'b0;
    end else if (gate) begin
      freq_next = freq + transfer;
      freq_valid_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq       <= '0;
      freq_valid <= 1'b0;
    end else begin
      freq       <= freq_next;
      freq_valid <= freq_valid_next;
    end
  end

  // Common step and reference phase

  logic signed [STEP_W-1:0] step_source;
  logic signed [STEP_W-1:0] step_next;
  logic        [STEP_W-1:0] ref_phase;
  logic        [ SLOTS-1:0] tracking_all;
  logic        [ SLOTS-1:0] marked_all;
  logic        [ SLOTS-1:0] follow_set;
  logic                     follow_valid;
  logic        [PHYS_W-1:0] follow;

  assign tracking_all = SLOTS'(tracking);
  assign marked_all   = SLOTS'(tracking & watch_armed);

  // Without a master the common phase follows a tracking lane, so the lanes that acquire on
  // their own stay near it. That holds once F is valid too, because F lacks whatever part of a
  // frequency step the lanes' integrators hold and no transfer has moved yet, and a common
  // phase run on F would then leave every lane at up to a code per beat until its phase watch
  // fired. We take the lowest one that holds a good marker, because a lane that is still pulling
  // in drags the reference, and with it the phase watch of every armed lane.
  assign follow_set   = (|marked_all) ? marked_all : tracking_all;

  always_comb begin
    follow_valid = 1'b0;
    follow = '0;
    for (int p = NUM_PHYS - 1; p >= 0; p--) begin
      if (follow_set[p]) begin
        follow_valid = 1'b1;
        follow = PHYS_W'(p);
      end
    end
  end

  always_comb begin
    if (keep) begin
      step_source = step_all[master];
    end else if (follow_valid) begin
      step_source = step_all[follow];
    end else begin
      step_source = freq;
    end
  end

  always_comb begin
    if (step_source > STEP_LIMIT) begin
      step_next = STEP_LIMIT;
    end else if (step_source < -STEP_LIMIT) begin
      step_next = -STEP_LIMIT;
    end else begin
      step_next = step_source;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      common_step <= '0;
      ref_phase   <= '0;
    end else begin
      common_step <= step_next;
      ref_phase   <= ref_phase + common_step;
    end
  end

  assign ref_pi_code = ref_phase[STEP_W-1-:PI_W];

  // Lane copies

  // Each lane takes these values from registers whose only loads are in that lane, loaded in the
  // same beat as ours. One register into all nine lanes gave bit 0 of F a single inverter with
  // a fan-out of 38 ahead of every lane's sums of F. The keep stops synthesis from joining the
  // equal copies back into one register.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_freq        <= '0;
      lane_freq_valid  <= '0;
      lane_transfer    <= '0;
      lane_common_step <= '0;
    end else begin
      for (int p = 0; p < int'(NUM_PHYS); p++) begin
        lane_freq[p]        <= freq_next;
        lane_freq_valid[p]  <= freq_valid_next;
        lane_transfer[p]    <= transfer_next;
        lane_common_step[p] <= step_next;
      end
    end
  end

`ifndef SYNTHESIS
  a_freq_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) freq <= STEP_LIMIT && freq >= -STEP_LIMIT);

  a_freq_moves_within_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) freq_valid |-> (freq - $past(
      freq
  )) <= TRANSFER_LIMIT && (freq - $past(
      freq
  )) >= -TRANSFER_LIMIT);

  a_transfer_within_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer <= TRANSFER_LIMIT && transfer >= -TRANSFER_LIMIT);

  a_freq_takes_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 1'b1 |-> freq == $past(
      freq
  ) + $past(
      transfer
  ) || !freq_valid);

  a_no_transfer_without_master :
  assert property (@(posedge clk) disable iff (!rst_n) transfer != '0 |-> master_valid && $past(
      keep
  ) && settle == '0);

  a_transfer_only_when_gated :
  assert property (@(posedge clk) disable iff (!rst_n) !gate |-> transfer == '0);

  a_ref_code_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 1'b1 |-> PI_W'(ref_pi_code - $past(
      ref_pi_code
  )) <= PI_W'(4) || PI_W'(ref_pi_code - $past(
      ref_pi_code
  )) >= PI_W'(64 - 4));

  a_follows_tracking_lane :
  assert property (@(posedge clk) disable iff (!rst_n) follow_valid |-> tracking_all[follow]);

  a_follows_marked_lane :
  assert property (@(posedge clk) disable iff (!rst_n) (|marked_all) |-> marked_all[follow]);

  a_follows_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_valid |-> (follow_set & ((SLOTS'(1) << follow) - SLOTS'(1))) == '0);

  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_copy_check
    a_lane_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_freq[p] == freq && lane_freq_valid[p] == freq_valid &&
        lane_transfer[p] == transfer && lane_common_step[p] == common_step);
  end

  a_common_step_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      common_step <= STEP_LIMIT && common_step >= -STEP_LIMIT);
`endif

endmodule
