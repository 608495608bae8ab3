// Reset synchronizer: asserts at once, releases after STAGES rising edges
module ajr_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  logic [STAGES-1:0] sync_q;

  logic [STAGES-1:0] sync_d;

  if (STAGES == 1) begin : g_one
    assign sync_d = 1'b1;
  end else begin : g_chain
    assign sync_d = {sync_q[STAGES-2:0], 1'b1};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= sync_d;
    end
  end

  assign rst_n_sync = sync_q[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    if (STAGES < 1) $fatal(1, "ajr_reset_sync needs at least one stage");
  end

  // Some simulators evaluate disable iff only at the clock edge, so we keep
  // to properties that a reset pulse between two edges cannot break.
  chain_full :
  assert property (@(posedge clk) rst_n_sync |-> &sync_q);

  release_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_q[0] |-> !rst_n_sync [* STAGES]);
`endif

endmodule
