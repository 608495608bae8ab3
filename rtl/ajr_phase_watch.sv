// Phase watch of one lane.
// The clock recovery moves the lane's phase by its own applied step and the reference phase by
// the common step, so the sum of their difference over the beats is the lane's unwrapped phase
// against the common phase. We take that sum from zero at every good marker of a tracking lane
// (the snapshot) and raise the alarm when it moves more than PHASE_ALARM_CODES from it: the
// lane has then slipped or walked half a UI since its alignment was last confirmed. The alarm
// restarts the marker hunt for one cycle and holds the lane's good state low until the lane is
// marker-locked again, and the watch waits for the next good marker before it compares again.
// Only a snapshot taken with CDR lock arms the watch, and losing the lock disarms it, so
// `confirmed` tells the lane that a good marker has been seen since the lock last rose.
module ajr_phase_watch #(
    // Every lane unit takes the build configuration, and the watch needs none of its fields
    // verilator lint_off UNUSEDPARAM
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    // The assertions use rst_n in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic soft_reset,

    input logic                              tracking,
    input logic                              cdr_lock,
    input logic signed [ajr_pkg::STEP_W-1:0] step,
    input logic signed [ajr_pkg::STEP_W-1:0] common_step,
    input logic                              good_marker,
    input logic                              marker_lock,

    output logic armed,
    output logic confirmed,
    output logic alarm,
    output logic alarm_held
);

  import ajr_pkg::*;

  // The difference stays within the limit plus one beat of both steps (4 codes each) while the
  // watch compares, and the watch stops comparing when it passes the limit.
  localparam int unsigned STEP_LIMIT_CODES = 4;
  localparam int unsigned INT_W = $clog2(PHASE_ALARM_CODES + 2 * STEP_LIMIT_CODES + 1) + 1;
  localparam int unsigned DIFF_W = INT_W + STEP_FRAC;
  localparam logic signed [DIFF_W-1:0] LIMIT = DIFF_W'(PHASE_ALARM_CODES << STEP_FRAC);

  // The lane's phase takes its step in the beat the step register shows it, while the reference
  // phase takes the common step one beat after the common step register shows it
  logic signed [STEP_W-1:0] common_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      common_step_q <= '0;
    end else begin
      common_step_q <= common_step;
    end
  end

  logic signed [DIFF_W-1:0] diff;
  logic signed [DIFF_W-1:0] diff_next;
  logic                     over;
  logic                     snapshot;
  logic                     marker_lock_q;

  assign diff_next = diff + DIFF_W'(step) - DIFF_W'(common_step_q);
  assign over = (diff_next > LIMIT) || (diff_next < -LIMIT);
  // A lane on a wrong trial frequency can take a good marker as its phase sweeps through the
  // eye. Arming it would make it the reference of every other watch before F is valid.
  assign snapshot = good_marker && tracking && cdr_lock;
  assign confirmed = armed || snapshot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      diff  <= '0;
      alarm <= 1'b0;
    end else if (soft_reset || !tracking || !cdr_lock) begin
      armed <= 1'b0;
      diff  <= '0;
      alarm <= 1'b0;
    end else if (snapshot) begin
      armed <= 1'b1;
      diff  <= '0;
      alarm <= 1'b0;
    end else if (armed && over) begin
      armed <= 1'b0;
      diff  <= '0;
      alarm <= 1'b1;
    end else begin
      diff  <= armed ? diff_next : '0;
      alarm <= 1'b0;
    end
  end

  // The held alarm ends when the marker lock rises again, not in the cycle of a new alarm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_lock_q <= 1'b0;
      alarm_held    <= 1'b0;
    end else begin
      marker_lock_q <= marker_lock;
      if (soft_reset) begin
        alarm_held <= 1'b0;
      end else if (tracking && cdr_lock && !snapshot && armed && over) begin
        alarm_held <= 1'b1;
      end else if (marker_lock && !marker_lock_q) begin
        alarm_held <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_alarm_is_held :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |-> alarm_held);

  a_alarm_after_armed :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |-> !armed && $past(armed));

  a_diff_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) diff <= LIMIT && diff >= -LIMIT);

  a_idle_when_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n) !armed |-> diff == '0);

  a_armed_with_lock :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> $past(cdr_lock));

  a_lock_loss_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) !cdr_lock |=> !armed);
`endif

endmodule
