// Shared eye histogram of the equalized values at the timing positions of one lane.
// A start clears the bins and collects the window beats that follow it. Each
// beat takes the selected lane's K values, counts per bin how many fall into it
// in one stage, and adds those counts to saturating bin counters in the next.
module ajr_eye_hist #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG)
) (
    input logic clk,
    // Assertions read rst_n in disable iff, which lint reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                       start,
    input logic [ajr_pkg::PHYS_W-1:0] lane,
    input logic [               15:0] window,

    input logic                 [NUM_PHYS-1:0]            pd_valid,
    input ajr_pkg::ajr_pd_pos_t [NUM_PHYS-1:0][CFG.K-1:0] pd,

    output logic [ajr_pkg::EYE_BINS-1:0][ajr_pkg::EYE_CNT_W-1:0] eye_bins,
    output logic                                                 busy,
    output logic                                                 done
);

  import ajr_pkg::*;

  localparam int unsigned K = CFG.K;
  localparam int unsigned BIN_W = $clog2(EYE_BINS);
  localparam int unsigned HIT_W = $clog2(K + 1);
  localparam int unsigned LANE_INDEX_W = $clog2(NUM_PHYS);

  // Window control
  logic [PHYS_W-1:0] lane_sel;
  logic [15:0] remaining;
  logic collect;

  assign collect = busy && remaining != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sel  <= '0;
      remaining <= '0;
    end else if (start) begin
      lane_sel  <= lane;
      remaining <= window;
    end else if (collect) begin
      remaining <= remaining - 1'b1;
    end
  end

  // Lane select stage
  logic [K-1:0][BIN_W-1:0] sample_bin;
  logic sample_valid;
  logic sample_live;
  logic lane_exists;
  logic [LANE_INDEX_W-1:0] lane_index;

  assign lane_exists = lane_sel < PHYS_W'(NUM_PHYS);
  assign lane_index  = lane_exists ? lane_sel[LANE_INDEX_W-1:0] : '0;

  // Selected lane, by compare rather than index, since NUM_PHYS is not a power of two
  logic selected_valid;
  ajr_pd_pos_t [K-1:0] selected_pd;

  always_comb begin
    selected_valid = 1'b0;
    selected_pd = '0;
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      if (lane_index == LANE_INDEX_W'(p)) begin
        selected_valid = pd_valid[p];
        selected_pd = pd[p];
      end
    end
  end

  // Beats of the window move down the pipeline whether or not the lane is valid, so
  // that done comes a fixed time after the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      sample_live  <= 1'b0;
    end else begin
      sample_valid <= collect && !start;
      sample_live  <= lane_exists && selected_valid;
    end
  end

  // The bin index is v >>> 2 offset by 32, which is the top six bits with the sign inverted
  for (genvar i = 0; i < K; i++) begin : g_sample
    always_ff @(posedge clk) begin
      sample_bin[i] <= {~selected_pd[i].value[EQ_W-1], selected_pd[i].value[EQ_W-2:EQ_W-BIN_W]};
    end
  end

  // Hit count stage
  logic [EYE_BINS-1:0][HIT_W-1:0] hits;
  logic hits_valid;

  for (genvar n = 0; n < EYE_BINS; n++) begin : g_hits
    logic [HIT_W-1:0] count;

    always_comb begin
      count = '0;
      for (int i = 0; i < K; i++) begin
        count = count + HIT_W'(sample_live && sample_bin[i] == BIN_W'(n));
      end
    end

    always_ff @(posedge clk) begin
      hits[n] <= count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits_valid <= 1'b0;
    end else begin
      hits_valid <= sample_valid && !start;
    end
  end

  // Saturating bin counters
  for (genvar n = 0; n < EYE_BINS; n++) begin : g_bin
    logic [EYE_CNT_W:0] total;

    assign total = {1'b0, eye_bins[n]} + (EYE_CNT_W + 1)'(hits[n]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eye_bins[n] <= '0;
      end else if (start) begin
        eye_bins[n] <= '0;
      end else if (hits_valid) begin
        eye_bins[n] <= total[EYE_CNT_W] ? '1 : total[EYE_CNT_W-1:0];
      end
    end
  end

  // Busy until the last collected beat has been counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
      done <= 1'b0;
    end else if (busy && remaining == '0 && !sample_valid && !hits_valid) begin
      busy <= 1'b0;
      done <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  property p_done_after_busy;
    @(posedge clk) disable iff (!rst_n) done && !$past(
        done
    ) |-> $past(
        busy
    ) && !busy;
  endproperty
  a_done_after_busy :
  assert property (p_done_after_busy);

  property p_start_clears;
    @(posedge clk) disable iff (!rst_n) start |=> busy && !done && eye_bins == '0;
  endproperty
  a_start_clears :
  assert property (p_start_clears);

  property p_bins_still_when_idle;
    @(posedge clk) disable iff (!rst_n) !busy && !start |=> $stable(
        eye_bins
    );
  endproperty
  a_bins_still_when_idle :
  assert property (p_bins_still_when_idle);

  property p_not_busy_and_done;
    @(posedge clk) disable iff (!rst_n) !(busy && done);
  endproperty
  a_not_busy_and_done :
  assert property (p_not_busy_and_done);
`endif

endmodule
