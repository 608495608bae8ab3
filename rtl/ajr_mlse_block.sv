// One sliding trellis block: MLSE_OVERLAP steps of pre-overlap, MLSE_BLOCK
// decided steps and MLSE_OVERLAP steps of post-overlap, started from equal
// state metrics. Each sample rides its own delay line until the stage before
// its step, where its branch metrics are formed and registered, and the
// add-compare-select runs ACS_PER_STAGE steps per stage with the survivors
// carried by register exchange. The stage after the last step picks the best
// state and registers its decisions as level indices.
module ajr_mlse_block
  import ajr_pkg::*;
#(
    parameter ajr_pkg::ajr_cfg_t CFG       = ajr_pkg::AJR_CFG_DEFAULT,
    parameter int unsigned       ERR_MAG_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic signed [CFG.MLSE_BLOCK+2*CFG.MLSE_OVERLAP-1:0][EQ_W-1:0] in_sample,
    input logic [CFG.MLSE_BLOCK+2*CFG.MLSE_OVERLAP-1:0] in_tag,
    input logic signed [1:0][NUM_EXPECTED-1:0][EXP_W-1:0] expected,
    output logic [CFG.MLSE_BLOCK-1:0][1:0] decision
);

  localparam int unsigned BLOCK = CFG.MLSE_BLOCK;
  localparam int unsigned OVERLAP = CFG.MLSE_OVERLAP;
  localparam int unsigned STEPS = BLOCK + 2 * OVERLAP;
  localparam int unsigned PER_STAGE = CFG.ACS_PER_STAGE;
  localparam int unsigned STAGES = STEPS / PER_STAGE;
  localparam int unsigned BRANCH_W = 2 * ERR_MAG_W;

  // Wrapped metrics stay ordered while their spread is below half the range.
  // The spread never exceeds one largest branch metric, and a compare adds
  // one more, so two bits above the branch width are enough.
  localparam int unsigned METRIC_W = BRANCH_W + 2;

  typedef logic [NUM_LEVELS-1:0][METRIC_W-1:0] metrics_t;
  typedef logic [NUM_LEVELS-1:0][BLOCK-1:0][1:0] paths_t;
  typedef logic [NUM_EXPECTED-1:0][BRANCH_W-1:0] branches_t;

  branches_t [STEPS-1:0] branch;
  logic      [ STAGES:0] stage_valid;
  metrics_t  [ STAGES:0] stage_metric;
  paths_t    [ STAGES:0] stage_path;

  // Sample delay lines and branch metrics
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int unsigned DEPTH = step / PER_STAGE;

    logic signed [DEPTH:0][EQ_W-1:0] line_sample;
    logic        [DEPTH:0]           line_tag;
    branches_t                       metric;
    branches_t                       branch_q;

    assign line_sample[0] = in_sample[step];
    assign line_tag[0] = in_tag[step];

    for (genvar delay = 1; delay <= DEPTH; delay++) begin : g_delay
      always_ff @(posedge clk) begin
        line_sample[delay] <= line_sample[delay-1];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line_tag[delay] <= 1'b0;
        end else begin
          line_tag[delay] <= line_tag[delay-1];
        end
      end
    end

    ajr_mlse_bm #(
        .CFG      (CFG),
        .ERR_MAG_W(ERR_MAG_W)
    ) u_bm (
        .sample  (line_sample[DEPTH]),
        .tag     (line_tag[DEPTH]),
        .expected(expected),
        .metric  (metric)
    );

    always_ff @(posedge clk) begin
      branch_q <= metric;
    end

    assign branch[step] = branch_q;
  end

  // Valid for the checks only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= in_valid;
    end
  end

  // Equal start metrics, empty paths
  assign stage_metric[0] = '0;
  assign stage_path[0]   = '0;

  // Add-compare-select stages
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    metrics_t metric_q;
    paths_t   path_q;

    for (genvar sub = 0; sub < PER_STAGE; sub++) begin : g_sub
      localparam int unsigned STEP = stage * PER_STAGE + sub;

      metrics_t                                  metric_in;
      paths_t                                    path_in;
      metrics_t                                  metric_out;
      paths_t                                    path_out;
      logic     [NUM_LEVELS-1:0][           1:0] previous;
      logic     [NUM_LEVELS-1:0][NUM_LEVELS-1:0] winner;

      if (sub == 0) begin : g_first
        assign metric_in = stage_metric[stage];
        assign path_in   = stage_path[stage];
      end else begin : g_next
        assign metric_in = g_sub[sub-1].metric_out;
        assign path_in   = g_sub[sub-1].path_out;
      end

      ajr_mlse_acs #(
          .CFG     (CFG),
          .BRANCH_W(BRANCH_W),
          .METRIC_W(METRIC_W)
      ) u_acs (
          .metric_in (metric_in),
          .branch    (branch[STEP]),
          .metric_out(metric_out),
          .previous  (previous),
          .winner    (winner)
      );

      // Register exchange
      always_comb begin
        for (int level = 0; level < NUM_LEVELS; level++) begin
          path_out[level] = path_in[previous[level]];
          if (STEP >= OVERLAP && STEP < OVERLAP + BLOCK) begin
            path_out[level][STEP-OVERLAP] = 2'(level);
          end
        end
      end

`ifndef SYNTHESIS
      // verilator lint_off SYNCASYNCNET
      for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_check
        a_winner_onehot :
        assert property (@(posedge clk) disable iff (!rst_n) stage_valid[stage] |-> $onehot(
            winner[level]
        ));
      end
      // verilator lint_on SYNCASYNCNET
`endif
    end

    always_ff @(posedge clk) begin
      metric_q <= g_sub[PER_STAGE-1].metric_out;
      path_q   <= g_sub[PER_STAGE-1].path_out;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[stage+1] <= 1'b0;
      end else begin
        stage_valid[stage+1] <= stage_valid[stage];
      end
    end

    assign stage_metric[stage+1] = metric_q;
    assign stage_path[stage+1]   = path_q;
  end

  // Best state and its decisions
  logic [NUM_LEVELS-1:0] best_winner;
  logic [           1:0] best;
  // verilator lint_off UNUSEDSIGNAL
  // Only the index of the best state is needed.
  logic [  METRIC_W-1:0] best_metric;
  // verilator lint_on UNUSEDSIGNAL

  ajr_mlse_min4 #(
      .CFG     (CFG),
      .METRIC_W(METRIC_W)
  ) u_best (
      .candidate(stage_metric[STAGES]),
      .winner   (best_winner),
      .index    (best),
      .minimum  (best_metric)
  );

  always_ff @(posedge clk) begin
    decision <= stage_path[STAGES][best];
  end

`ifndef SYNTHESIS
  // The checks take the reset as a synchronous disable.
  // verilator lint_off SYNCASYNCNET
  a_best_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[STAGES] |-> $onehot(
      best_winner
  ));

  // Each symbol's tag reaches its branch metric unchanged. The check looks
  // back up to the whole trellis depth, which costs simulation time only.
  // verilator lint_off TICKCOUNT
  for (genvar step = PER_STAGE; step < STEPS; step++) begin : g_tag_check
    a_tag_carried :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[step/PER_STAGE-1] |-> g_step[step].line_tag[step/PER_STAGE] ==
        $past(
        in_tag[step], step / PER_STAGE
    ));
  end

  // verilator lint_on TICKCOUNT
  // verilator lint_on SYNCASYNCNET

  initial begin
    if (STEPS % PER_STAGE != 0) $error("ACS_PER_STAGE must divide the trellis steps of a block");
    if (OVERLAP < 8) $error("MLSE_OVERLAP must be at least 8");
  end
`endif

endmodule
