// Miter of two MLSE blocks that differ only in their start metrics. From stage
// to stage, the second block's four metrics are the first one's plus the
// common start offset, both blocks hold the same survivors, and the first
// block's metrics lie within one branch range above a base that the harness
// tracks. The step contracts are assumed here and proved by the lemma tasks.
module mlse_offset #(
    parameter int unsigned ERR_MAG_W  = 6,
    parameter int unsigned BLOCK      = ajr_pkg::AJR_CFG_DEFAULT.MLSE_BLOCK,
    parameter int unsigned OVERLAP    = ajr_pkg::AJR_CFG_DEFAULT.MLSE_OVERLAP,
    parameter int unsigned PER_STAGE  = ajr_pkg::AJR_CFG_DEFAULT.ACS_PER_STAGE,
    parameter int unsigned CHECK_FROM = 0,
    parameter int unsigned CHECK_TO   = (BLOCK + 2 * OVERLAP) / PER_STAGE
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic signed [BLOCK+2*OVERLAP-1:0][ajr_pkg::EQ_W-1:0] in_sample,
    input logic [BLOCK+2*OVERLAP-1:0] in_tag,
    input logic signed [1:0][ajr_pkg::NUM_EXPECTED-1:0][ajr_pkg::EXP_W-1:0] expected
);

  import ajr_pkg::*;

  function automatic ajr_cfg_t block_cfg();
    ajr_cfg_t cfg;
    cfg = AJR_CFG_DEFAULT;
    cfg.MLSE_BLOCK = BLOCK;
    cfg.MLSE_OVERLAP = OVERLAP;
    cfg.ACS_PER_STAGE = PER_STAGE;
    return cfg;
  endfunction

  localparam ajr_cfg_t CFG = block_cfg();
  localparam int unsigned STEPS = BLOCK + 2 * OVERLAP;
  localparam int unsigned STAGES = STEPS / PER_STAGE;
  localparam int unsigned BRANCH_W = 2 * ERR_MAG_W;
  localparam int unsigned METRIC_W = BRANCH_W + 2;
  localparam logic [METRIC_W-1:0] SPREAD = METRIC_W'((1 << BRANCH_W) - 1);

  logic [BLOCK-1:0][1:0] decision;
  logic [BLOCK-1:0][1:0] moved_decision;

  // The design's block, and the block of the mutated copy
  ajr_mlse_block #(
      .CFG      (CFG),
      .ERR_MAG_W(ERR_MAG_W)
  ) u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sample(in_sample),
      .in_tag   (in_tag),
      .expected (expected),
      .decision (decision)
  );

  ajr_mlse_block #(
      .CFG      (CFG),
      .ERR_MAG_W(ERR_MAG_W)
  ) u_moved (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sample(in_sample),
      .in_tag   (in_tag),
      .expected (expected),
      .decision (moved_decision)
  );

  // Cycles since the start, for registers that have no reset
  logic [STAGES+1:1] seen_q = '0;
  logic [STAGES+1:0] seen;

  always_ff @(posedge clk) begin
    seen_q <= {seen_q[STAGES:1], 1'b1};
  end

  assign seen = {seen_q, 1'b1};

  // Start offset, and the window base of every stage
  logic [METRIC_W-1:0] offset;
  logic [STAGES:0][METRIC_W-1:0] base;
  logic [STEPS-1:0][METRIC_W-1:0] step_base;
  logic [STEPS-1:0][METRIC_W-1:0] next_base;

  assign offset  = u_moved.stage_metric[0][0] - u_gold.stage_metric[0][0];
  assign base[0] = u_gold.stage_metric[0][0];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [METRIC_W-1:0] base_q;

    always_ff @(posedge clk) begin
      base_q <= next_base[stage*PER_STAGE+PER_STAGE-1];
    end

    assign base[stage+1] = base_q;

    for (genvar sub = 0; sub < PER_STAGE; sub++) begin : g_sub
      localparam int unsigned STEP = stage * PER_STAGE + sub;

      if (sub == 0) begin : g_first
        assign step_base[STEP] = base[stage];
      end else begin : g_next
        assign step_base[STEP] = next_base[STEP-1];
      end

      // The design's step stays within its window
      mlse_acs_step #(
          .PROVE   (1'b0),
          .BRANCH_W(BRANCH_W),
          .METRIC_W(METRIC_W)
      ) u_step_contract (
          .metric    (u_gold.g_stage[stage].g_sub[sub].metric_in),
          .base      (step_base[STEP]),
          .metric_out(u_gold.g_stage[stage].g_sub[sub].metric_out),
          .winner    (u_gold.g_stage[stage].g_sub[sub].winner),
          .next_base (next_base[STEP])
      );

      // From the design's step to the mutated copy's
      mlse_acs_shift #(
          .PROVE   (1'b0),
          .BRANCH_W(BRANCH_W),
          .METRIC_W(METRIC_W)
      ) u_offset_contract (
          .metric        (u_gold.g_stage[stage].g_sub[sub].metric_in),
          .branch        (u_gold.branch[STEP]),
          .metric_out    (u_gold.g_stage[stage].g_sub[sub].metric_out),
          .previous      (u_gold.g_stage[stage].g_sub[sub].previous),
          .winner        (u_gold.g_stage[stage].g_sub[sub].winner),
          .moved         (u_moved.g_stage[stage].g_sub[sub].metric_in),
          .moved_branch  (u_moved.branch[STEP]),
          .moved_out     (u_moved.g_stage[stage].g_sub[sub].metric_out),
          .moved_previous(u_moved.g_stage[stage].g_sub[sub].previous),
          .moved_winner  (u_moved.g_stage[stage].g_sub[sub].winner),
          .offset        (offset)
      );
    end
  end

  mlse_best_shift #(
      .PROVE   (1'b0),
      .METRIC_W(METRIC_W)
  ) u_best_contract (
      .candidate   (u_gold.stage_metric[STAGES]),
      .winner      (u_gold.best_winner),
      .moved       (u_moved.stage_metric[STAGES]),
      .moved_winner(u_moved.best_winner),
      .offset      (offset)
  );

  // Both copies power up with the same sample lines and branch metrics, so
  // these agree in every cycle
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int unsigned DEPTH = step / PER_STAGE;

    for (genvar delay = 1; delay <= DEPTH; delay++) begin : g_delay
      always_comb begin
        if (!seen[1]) begin
          assume (u_moved.g_step[step].line_sample[delay] == u_gold.g_step[step].line_sample[delay]);
          assume (u_moved.g_step[step].line_tag[delay] == u_gold.g_step[step].line_tag[delay]);
        end
        assert (u_moved.g_step[step].line_sample[delay] == u_gold.g_step[step].line_sample[delay]);
        assert (u_moved.g_step[step].line_tag[delay] == u_gold.g_step[step].line_tag[delay]);
      end
    end

    always_comb begin
      if (!seen[1]) assume (u_moved.branch[step] == u_gold.branch[step]);
      assert (u_moved.branch[step] == u_gold.branch[step]);
    end
  end

  // Stage relation. A run can check a range of stages and take the stage
  // before it as given, when a run that checks that stage proves it.
  logic [STAGES:0] related;

  for (genvar stage = 0; stage <= STAGES; stage++) begin : g_check
    always_comb begin
      related[stage] = u_moved.stage_path[stage] == u_gold.stage_path[stage];
      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (METRIC_W'(u_gold.stage_metric[stage][level] - base[stage]) > SPREAD) begin
          related[stage] = 1'b0;
        end
        if (u_moved.stage_metric[stage][level] !=
            METRIC_W'(u_gold.stage_metric[stage][level] + offset)) begin
          related[stage] = 1'b0;
        end
      end
    end

    if (stage >= CHECK_FROM && stage <= CHECK_TO) begin : g_assert
      always_comb begin
        if (seen[stage]) assert (related[stage]);
      end
    end else if (stage + 1 == CHECK_FROM) begin : g_given
      always_comb begin
        if (seen[stage]) assume (related[stage]);
      end
    end
  end

  // The outputs
  if (CHECK_TO == STAGES) begin : g_output
    always_comb begin
      if (seen[STAGES+1]) assert (moved_decision == decision);
    end
  end

endmodule
