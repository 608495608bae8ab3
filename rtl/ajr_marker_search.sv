// Marker search over every symbol offset of a two-beat window.
// Each offset of the older beat is checked in parallel for a header with the
// right sync, a good CRC and, when one is expected, the right lane ID. The
// earliest matching offset wins, and its ID and sequence count are picked
// out of the saved header bits one cycle later. The sync and CRC results of
// every offset also go out at once, so that a locked lane can see markers
// away from its own position.
module ajr_marker_search #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned SYMBOL_OFFSET_W = $clog2(CFG.P)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                                              window_valid,
    input logic [           2*CFG.P-1:0][ajr_pkg::SYM_W-1:0] window,
    input logic [ajr_pkg::LANE_ID_W-1:0]                     hunt_id,
    input logic                                              hunt_id_valid,

    output logic [CFG.P-1:0] sync_found,
    output logic [CFG.P-1:0] framed_found,

    output logic                          hit_valid,
    output logic [   SYMBOL_OFFSET_W-1:0] hit_offset,
    output logic [ajr_pkg::LANE_ID_W-1:0] hit_id,
    output logic [    ajr_pkg::SEQ_W-1:0] hit_seq
);

  import ajr_pkg::*;

  localparam int unsigned P = CFG.P;
  localparam int unsigned SPAN = P + MARKER_HEADER_SYMBOLS - 1;
  localparam int unsigned MESSAGE_W = LANE_ID_W + SEQ_W;

  logic [P-1:0] candidate;
  logic [P-1:0] candidate_q;
  logic [SPAN-1:0] header_bits_q;
  logic [P-1:0] first;
  logic [SYMBOL_OFFSET_W-1:0] first_offset;
  logic [MESSAGE_W-1:0] first_message;

  // Stage 1: header checks at every offset
  for (genvar o = 0; o < P; o++) begin : g_offset
    logic sync_ok;
    logic crc_ok;
    logic [LANE_ID_W-1:0] id;
    // The count is taken from the saved header bits after the earliest hit
    // is known, so the per-offset copy goes unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SEQ_W-1:0] seq;
    /* verilator lint_on UNUSEDSIGNAL */

    ajr_marker_header u_header (
        .header (window[o+:MARKER_HEADER_SYMBOLS]),
        .sync_ok(sync_ok),
        .crc_ok (crc_ok),
        .id     (id),
        .seq    (seq)
    );

    assign sync_found[o] = window_valid && sync_ok;
    assign framed_found[o] = window_valid && sync_ok && crc_ok;
    assign candidate[o] = framed_found[o] && (!hunt_id_valid || (id == hunt_id));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= '0;
    end else if (soft_reset) begin
      candidate_q <= '0;
    end else begin
      candidate_q <= candidate;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SPAN; i++) begin
      header_bits_q[i] <= window[i][1];
    end
  end

  // Stage 2: earliest offset and its fields
  assign first = candidate_q & (~candidate_q + P'(1));

  always_comb begin
    first_offset  = '0;
    first_message = '0;
    for (int o = 0; o < P; o++) begin
      if (first[o]) begin
        first_offset = first_offset | SYMBOL_OFFSET_W'(o);
        for (int j = 0; j < MESSAGE_W; j++) begin
          first_message[MESSAGE_W-1-j] = first_message[MESSAGE_W-1-j] |
              header_bits_q[o+MARKER_ID_POS+j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid <= 1'b0;
    end else if (soft_reset) begin
      hit_valid <= 1'b0;
    end else begin
      hit_valid <= |candidate_q;
    end
  end

  always_ff @(posedge clk) begin
    hit_offset <= first_offset;
    hit_id <= first_message[MESSAGE_W-1-:LANE_ID_W];
    hit_seq <= first_message[SEQ_W-1:0];
  end

`ifndef SYNTHESIS
  first_is_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first));

  hit_follows_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (|candidate_q && !soft_reset) |=> hit_valid);
`endif

endmodule
