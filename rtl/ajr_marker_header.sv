// Field decode and checks of one 32-symbol marker header
module ajr_marker_header (
    input  logic [ajr_pkg::MARKER_HEADER_SYMBOLS-1:0][ajr_pkg::SYM_W-1:0] header,
    output logic                                                          sync_ok,
    output logic                                                          crc_ok,
    output logic [            ajr_pkg::LANE_ID_W-1:0]                     id,
    output logic [                ajr_pkg::SEQ_W-1:0]                     seq
);

  import ajr_pkg::*;

  logic [MARKER_HEADER_SYMBOLS-1:0] bits;
  logic [CRC_W-1:0] received_crc;
  logic [CRC_W-1:0] computed_crc;
  logic [MARKER_SYNC_W-1:0] sync;

  // Outer levels only, header bit in the Gray MSB, first symbol is the MSB
  logic outer_ok;

  always_comb begin
    outer_ok = 1'b1;
    for (int j = 0; j < MARKER_HEADER_SYMBOLS; j++) begin
      outer_ok = outer_ok & ~header[j][0];
      bits[MARKER_HEADER_SYMBOLS-1-j] = header[j][1];
    end
  end

  assign sync = bits[MARKER_HEADER_SYMBOLS-1-:MARKER_SYNC_W];
  assign id = bits[MARKER_HEADER_SYMBOLS-1-MARKER_ID_POS-:LANE_ID_W];
  assign seq = bits[MARKER_HEADER_SYMBOLS-1-MARKER_SEQ_POS-:SEQ_W];
  assign received_crc = bits[MARKER_HEADER_SYMBOLS-1-MARKER_CRC_POS-:CRC_W];

  ajr_marker_crc u_crc (
      .message({id, seq}),
      .crc    (computed_crc)
  );

  assign sync_ok = outer_ok && (sync == MARKER_SYNC);
  assign crc_ok  = (received_crc == computed_crc);

endmodule
