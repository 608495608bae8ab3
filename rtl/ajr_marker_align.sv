// Beat rotation onto the marker's symbol offset
module ajr_marker_align #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned SYMBOL_OFFSET_W = $clog2(CFG.P)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                                           window_valid,
    input logic [        2*CFG.P-1:0][ajr_pkg::SYM_W-1:0] window,
    input logic [SYMBOL_OFFSET_W-1:0]                     offset,

    output logic                                 aligned_valid,
    output logic [CFG.P-1:0][ajr_pkg::SYM_W-1:0] aligned
);

  import ajr_pkg::*;

  localparam int unsigned BEAT_W = CFG.P * SYM_W;
  localparam int unsigned WINDOW_W = 2 * BEAT_W;

  // Only the low beat of the shifted window is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WINDOW_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted = window >> {offset, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_valid <= 1'b0;
    end else if (soft_reset) begin
      aligned_valid <= 1'b0;
    end else begin
      aligned_valid <= window_valid;
    end
  end

  always_ff @(posedge clk) begin
    aligned <= shifted[BEAT_W-1:0];
  end

endmodule
