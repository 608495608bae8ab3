// Sliding-block 1+αD Viterbi detector. Each beat is cut into P/MLSE_BLOCK
// trellis blocks that run side by side, and the output window sits
// MLSE_OVERLAP symbols back so that the last block's post-overlap ends with
// the beat (output symbol k of beat b is equalized symbol b·P + k - MLSE_OVERLAP).
// We keep the last 2·MLSE_OVERLAP samples of the previous valid beat, with
// their bank tags, for the first block's pre-overlap. Decisions leave Gray
// coded exactly ajr_mlse_latency(CFG) beats after the samples entered.
module ajr_mlse
  import ajr_pkg::*;
#(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               soft_reset,
    input  logic                               in_valid,
    input  logic signed [CFG.P-1:0][ EQ_W-1:0] in_data,
    input  logic                               in_tag,
    // verilator lint_off UNUSEDSIGNAL
    // The detector reads only the expected levels of each bank.
    input  ajr_bank_t   [      1:0]            banks,
    // verilator lint_on UNUSEDSIGNAL
    output logic                               out_valid,
    output logic        [CFG.P-1:0][SYM_W-1:0] out_data
);

  localparam int unsigned P = CFG.P;
  localparam int unsigned BLOCK = CFG.MLSE_BLOCK;
  localparam int unsigned OVERLAP = CFG.MLSE_OVERLAP;
  localparam int unsigned STEPS = BLOCK + 2 * OVERLAP;
  localparam int unsigned NUM_BLOCKS = P / BLOCK;
  localparam int unsigned HISTORY = 2 * OVERLAP;
  localparam int unsigned WINDOW = P + HISTORY;
  localparam int unsigned LATENCY = ajr_mlse_latency(CFG);

  // Error magnitude saturates at 63 LSB, about four level units
  localparam int unsigned ERR_MAG_W = 6;

  logic signed [1:0][NUM_EXPECTED-1:0][EXP_W-1:0] expected;

  assign expected[0] = banks[0].expected;
  assign expected[1] = banks[1].expected;

  // Window of the previous samples and this beat
  logic signed [ WINDOW-1:0][EQ_W-1:0] window_sample_q;
  logic        [ WINDOW-1:0]           window_tag_q;
  logic        [LATENCY-1:1]           valid_q;

  // The history is reset so that the first beat after a reset is decided
  // from known samples.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sample_q <= '0;
      window_tag_q    <= '0;
    end else if (soft_reset) begin
      window_sample_q <= '0;
      window_tag_q    <= '0;
    end else if (in_valid) begin
      window_sample_q <= {in_data, window_sample_q[P+:HISTORY]};
      window_tag_q    <= {{P{in_tag}}, window_tag_q[P+:HISTORY]};
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (soft_reset) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:1], in_valid};
    end
  end

  // Trellis blocks
  logic [NUM_BLOCKS-1:0][BLOCK-1:0][1:0] decision;

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    ajr_mlse_block #(
        .CFG      (CFG),
        .ERR_MAG_W(ERR_MAG_W)
    ) u_block (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[1]),
        .in_sample(window_sample_q[BLOCK*block+:STEPS]),
        .in_tag   (window_tag_q[BLOCK*block+:STEPS]),
        .expected (expected),
        .decision (decision[block])
    );
  end

  // Gray decoding
  logic [P-1:0][SYM_W-1:0] gray;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      gray[k] = {decision[k/BLOCK][k%BLOCK][1], ^decision[k/BLOCK][k%BLOCK]};
    end
  end

  // Output is zero outside valid beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= '0;
    end else if (soft_reset || !valid_q[LATENCY-1]) begin
      out_valid <= 1'b0;
      out_data  <= '0;
    end else begin
      out_valid <= 1'b1;
      out_data  <= gray;
    end
  end

`ifndef SYNTHESIS
  // Banks that each beat in flight reads, for the stability check
  localparam int unsigned READ_STAGES = STEPS / CFG.ACS_PER_STAGE;

  logic [READ_STAGES:1][1:0] reads;
  logic [          1:0]      bank_in_use;

  assign reads[1] = {|window_tag_q, !(&window_tag_q)};

  for (genvar stage = 2; stage <= READ_STAGES; stage++) begin : g_reads
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads[stage] <= '0;
      end else begin
        reads[stage] <= reads[stage-1];
      end
    end
  end

  always_comb begin
    bank_in_use = '0;
    for (int stage = 1; stage <= READ_STAGES; stage++) begin
      bank_in_use = bank_in_use | (valid_q[stage] ? reads[stage] : 2'b00);
    end
  end

  // The checks take the reset as a synchronous disable.
  // verilator lint_off SYNCASYNCNET
  a_window_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !soft_reset |=> window_tag_q[HISTORY+:P] == {P{$past(
      in_tag
  )}});

  a_history_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !soft_reset |=> window_tag_q[0+:HISTORY] == $past(
      window_tag_q[P+:HISTORY]
  ));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !soft_reset ##1 !soft_reset [* LATENCY - 1] |=> out_valid);

  // verilator lint_off TICKCOUNT
  a_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));

  // verilator lint_on TICKCOUNT

  // A bank must hold still while a beat that reads it is in flight
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
    a_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        bank_in_use[bank]
    ) && bank_in_use[bank] |-> $stable(
        expected[bank]
    ));
  end

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_data == '0);

  // verilator lint_on SYNCASYNCNET

  initial begin
    if (P % BLOCK != 0) $error("P must be a multiple of MLSE_BLOCK");
    if (LATENCY != (STEPS / CFG.ACS_PER_STAGE) + 4) begin
      $error("MLSE pipeline does not match ajr_mlse_latency");
    end
  end
`endif

endmodule
