// Lane health monitor.
// We keep a windowed mean squared slicer error and watch signal detect, CDR
// lock and the bad-marker run, and declare the lane failed when any of them
// crosses its threshold once the lane has been up for a whole window. A
// failed lane clears after one more whole window of good health. Beside
// that, a fast quality detector drops quality_ok one cycle after a burst of
// large errors or a run of inner-only decisions, long before the slow
// checks could react.
module ajr_health #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    parameter type pd_pos_t = ajr_pkg::ajr_pd_pos_t
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                pd_valid,
    input pd_pos_t [CFG.K-1:0] pd,

    input logic                      signal_detect,
    input logic                      cdr_lock,
    input logic                      marker_lock,
    input logic                      good_marker,
    input logic                      bad_marker,
    input logic                      mapped,
    input logic                      hold_failed,
    input logic [ajr_pkg::MSE_W-1:0] mse_thresh,
    input logic [               3:0] mse_window_log2,
    input logic [               7:0] burst_thresh,
    input logic [               3:0] bad_marker_thresh,

    output logic [ajr_pkg::MSE_W-1:0] mse,
    output logic                      quality_ok,
    output logic                      failed,
    output logic                      failed_event
);

  import ajr_pkg::*;

  localparam int unsigned K_LOG2 = $clog2(CFG.K);
  localparam int unsigned SQUARE_W = 2 * ERR_W - 1;
  localparam int unsigned BEAT_SUM_W = SQUARE_W + K_LOG2;
  localparam int unsigned MAX_WINDOW_LOG2 = 15;
  localparam int unsigned ACC_W = BEAT_SUM_W + MAX_WINDOW_LOG2;
  localparam int unsigned WINDOW_CNT_W = MAX_WINDOW_LOG2;
  localparam int unsigned POS_CNT_W = $clog2(CFG.K + 1);
  localparam int unsigned BURST_BEATS = 4;
  localparam int unsigned DEAD_BEATS = 3;

  // Half the spacing of the default levels (-48, -16, +16, +48)
  localparam int HALF_SPACING = (int'(LEVEL_DEFAULT[2]) - int'(LEVEL_DEFAULT[1])) / 2;

  localparam logic [1:0] LEVEL_OUTER_LOW = 2'd0;
  localparam logic [1:0] LEVEL_OUTER_HIGH = 2'd3;

  typedef enum logic [1:0] {
    HEALTH_ACQUIRE = 2'd0,
    HEALTH_UP      = 2'd1,
    HEALTH_FAILED  = 2'd2
  } health_state_e;

  logic hold;
  assign hold = soft_reset;

  // Fast quality detector

  logic [POS_CNT_W-1:0] large_count;
  logic                 any_outer;
  logic                 burst_now;
  logic                 dead_now;

  always_comb begin
    large_count = '0;
    any_outer   = 1'b0;
    for (int k = 0; k < int'(CFG.K); k++) begin
      if (int'(pd[k].err) > HALF_SPACING || int'(pd[k].err) < -HALF_SPACING) begin
        large_count = large_count + POS_CNT_W'(1);
      end
      if (pd[k].level == LEVEL_OUTER_LOW || pd[k].level == LEVEL_OUTER_HIGH) begin
        any_outer = 1'b1;
      end
    end
  end

  // A zero threshold would count every beat as a burst, so it disables the check
  assign burst_now = pd_valid && (burst_thresh != '0) &&
                     ({{(8 - POS_CNT_W) {1'b0}}, large_count} >= burst_thresh);
  assign dead_now = pd_valid && !any_outer;

  logic [BURST_BEATS-2:0] burst_history;
  logic [ DEAD_BEATS-2:0] dead_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_history <= '0;
      dead_history  <= '0;
      quality_ok    <= 1'b1;
    end else if (hold) begin
      burst_history <= '0;
      dead_history  <= '0;
      quality_ok    <= 1'b1;
    end else begin
      burst_history <= {burst_history[BURST_BEATS-3:0], burst_now};
      dead_history  <= {dead_history[DEAD_BEATS-3:0], dead_now};
      quality_ok    <= !((burst_now && (&burst_history)) || (dead_now && (&dead_history)));
    end
  end

  // Squares of the slicer errors

  logic                           square_valid;
  logic [CFG.K-1:0][SQUARE_W-1:0] square;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
    end else if (hold) begin
      square_valid <= 1'b0;
    end else begin
      square_valid <= pd_valid;
    end
  end

  // The square of an ERR_W-bit value fits 2 * ERR_W - 1 bits unsigned
  function automatic logic [SQUARE_W-1:0] square_of(logic signed [ERR_W-1:0] err);
    logic [SQUARE_W-1:0] product;
    product = err * err;
    return product;
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < int'(CFG.K); k++) begin
      square[k] <= square_of(pd[k].err);
    end
  end

  // Sum over the beat

  logic [BEAT_SUM_W-1:0] beat_sum;
  logic [BEAT_SUM_W-1:0] beat_sum_next;

  always_comb begin
    beat_sum_next = '0;
    for (int k = 0; k < int'(CFG.K); k++) begin
      beat_sum_next = beat_sum_next + BEAT_SUM_W'(square[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sum <= '0;
    end else if (hold) begin
      beat_sum <= '0;
    end else begin
      beat_sum <= square_valid ? beat_sum_next : '0;
    end
  end

  // Window accumulation

  logic [WINDOW_CNT_W-1:0] window_count;
  logic [WINDOW_CNT_W-1:0] window_last;
  logic                    window_end;
  logic [       ACC_W-1:0] accumulator;
  logic [       ACC_W-1:0] window_total;
  logic                    window_done;
  // Only the low MSE_W bits can be set, because the mean of squares is below 2^SQUARE_W
  // verilator lint_off UNUSEDSIGNAL
  logic [       ACC_W-1:0] mean_shifted;
  // verilator lint_on UNUSEDSIGNAL

  assign window_last  = WINDOW_CNT_W'((32'd1 << mse_window_log2) - 32'd1);
  assign window_end   = (window_count >= window_last);
  assign window_total = accumulator + ACC_W'(beat_sum);
  assign mean_shifted = window_total >> (K_LOG2 + 32'(mse_window_log2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
      accumulator  <= '0;
      window_done  <= 1'b0;
      mse          <= '0;
    end else if (hold) begin
      window_count <= '0;
      accumulator  <= '0;
      window_done  <= 1'b0;
      mse          <= '0;
    end else begin
      window_done <= window_end;
      if (window_end) begin
        window_count <= '0;
        accumulator  <= '0;
        mse          <= MSE_W'(mean_shifted);
      end else begin
        window_count <= window_count + WINDOW_CNT_W'(1);
        accumulator  <= window_total;
      end
    end
  end

  // Health over the window

  health_state_e state;
  logic          beat_healthy;
  logic          declare;
  logic          spoil;
  logic          window_healthy;
  logic          window_clean;

  assign beat_healthy = pd_valid && signal_detect && cdr_lock && (marker_lock || !mapped);
  assign spoil = !beat_healthy || declare;

  // A window that saw the failure itself never counts towards recovery
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_healthy <= 1'b0;
      window_clean   <= 1'b0;
    end else if (hold) begin
      window_healthy <= 1'b0;
      window_clean   <= 1'b0;
    end else begin
      if (window_end) begin
        window_clean   <= window_healthy && !spoil;
        window_healthy <= 1'b1;
      end else if (spoil) begin
        window_healthy <= 1'b0;
      end
    end
  end

  // Bad-marker run

  logic [3:0] bad_run;
  logic       bad_run_hit;

  assign bad_run_hit = bad_marker && (bad_marker_thresh != '0) &&
                       ({1'b0, bad_run} + 5'd1 >= {1'b0, bad_marker_thresh});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_run <= '0;
    end else if (hold || good_marker) begin
      bad_run <= '0;
    end else if (bad_marker && bad_run != '1) begin
      bad_run <= bad_run + 4'd1;
    end
  end

  // Failure declaration

  logic mse_high;
  logic cause;

  assign mse_high = window_done && (mse > mse_thresh);
  assign cause = mse_high || !signal_detect || !cdr_lock || bad_run_hit;
  assign declare = (state == HEALTH_UP) && cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= HEALTH_ACQUIRE;
      failed_event <= 1'b0;
    end else if (hold) begin
      state        <= HEALTH_ACQUIRE;
      failed_event <= 1'b0;
    end else begin
      failed_event <= 1'b0;
      case (state)
        HEALTH_UP: begin
          if (declare) begin
            state        <= HEALTH_FAILED;
            failed_event <= 1'b1;
          end
        end
        HEALTH_ACQUIRE, HEALTH_FAILED: begin
          if (window_done && window_clean && !mse_high && !(state == HEALTH_FAILED && hold_failed)) begin
            state <= HEALTH_UP;
          end
        end
        default: state <= HEALTH_ACQUIRE;
      endcase
    end
  end

  assign failed = (state == HEALTH_FAILED);

`ifndef SYNTHESIS
  a_failed_event_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) failed_event |-> failed);

  a_failed_only_from_up :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(failed) |-> failed_event);

  a_recover_at_window :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      failed
  ) && !$past(
      hold
  ) |-> $past(
      window_done
  ));

  a_burst_drops_quality :
  assert property (@(posedge clk) disable iff (!rst_n || hold)
      (burst_now && (&burst_history)) |=> !quality_ok);

  a_dead_drops_quality :
  assert property (@(posedge clk) disable iff (!rst_n || hold)
      (dead_now && (&dead_history)) |=> !quality_ok);
`endif

endmodule
