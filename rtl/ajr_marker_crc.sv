// Marker CRC-8 over lane ID and sequence count
module ajr_marker_crc (
    input  logic [ajr_pkg::LANE_ID_W+ajr_pkg::SEQ_W-1:0] message,
    output logic [                   ajr_pkg::CRC_W-1:0] crc
);

  localparam int unsigned MESSAGE_W = ajr_pkg::LANE_ID_W + ajr_pkg::SEQ_W;

  always_comb begin
    logic feedback;
    crc = ajr_pkg::MARKER_CRC_INIT;
    for (int i = MESSAGE_W - 1; i >= 0; i--) begin
      feedback = crc[ajr_pkg::CRC_W-1] ^ message[i];
      crc = {crc[ajr_pkg::CRC_W-2:0], 1'b0};
      if (feedback) begin
        crc = crc ^ ajr_pkg::MARKER_CRC_POLY;
      end
    end
  end

endmodule
