// Marker search over every symbol offset of a two-beat window.
// Each offset of the older beat is checked in parallel for a header with the
// right sync, a good CRC and, when one is expected, the right lane ID. The
// earliest matching offset wins, and its ID and sequence count are picked
// out of the saved header bits one cycle later. The sync and CRC results of
// every offset also go out at once, so that a locked lane can see markers
// away from its own position. The offsets are taken in groups of 16: the
// first stage, which has time to spare, finds the earliest candidate within
// each group, and the second picks the earliest group.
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
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = P / GROUP;

  if (P % GROUP != 0) begin : g_bad_p
    $error("ajr_marker_search: P must be a multiple of %0d", GROUP);
  end

  logic [P-1:0] candidate;
  logic [GROUPS-1:0][GROUP-1:0] local_first;
  logic [GROUPS-1:0][GROUP-1:0] local_first_q;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_any_q;
  logic [SPAN-1:0] header_bits_q;
  logic [GROUPS-1:0] group_first;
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

  // Earliest candidate of each group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP-1:0] members;

    assign members = candidate[g*GROUP+:GROUP];
    assign local_first[g] = members & (~members + GROUP'(1));
    assign group_any[g] = |members;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_first_q <= '0;
      group_any_q   <= '0;
    end else if (soft_reset) begin
      local_first_q <= '0;
      group_any_q   <= '0;
    end else begin
      local_first_q <= local_first;
      group_any_q   <= group_any;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SPAN; i++) begin
      header_bits_q[i] <= window[i][1];
    end
  end

  // Stage 2: earliest group, and the fields of its earliest offset
  assign group_first = group_any_q & (~group_any_q + GROUPS'(1));

  always_comb begin
    first_offset  = '0;
    first_message = '0;
    for (int g = 0; g < int'(GROUPS); g++) begin
      for (int l = 0; l < int'(GROUP); l++) begin
        if (group_first[g] && local_first_q[g][l]) begin
          first_offset = first_offset | SYMBOL_OFFSET_W'(g * GROUP + l);
          for (int j = 0; j < MESSAGE_W; j++) begin
            first_message[MESSAGE_W-1-j] = first_message[MESSAGE_W-1-j] |
                header_bits_q[g*GROUP+l+MARKER_ID_POS+j];
          end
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
      hit_valid <= |group_any_q;
    end
  end

  always_ff @(posedge clk) begin
    hit_offset <= first_offset;
    hit_id <= first_message[MESSAGE_W-1-:LANE_ID_W];
    hit_seq <= first_message[SEQ_W-1:0];
  end

`ifndef SYNTHESIS
  group_first_is_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_first));

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_check
    local_first_is_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(local_first_q[g]));

    local_first_matches_group :
    assert property (@(posedge clk) disable iff (!rst_n) group_any_q[g] == (|local_first_q[g]));
  end

  hit_follows_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (|group_any_q && !soft_reset) |=> hit_valid);
`endif

endmodule
