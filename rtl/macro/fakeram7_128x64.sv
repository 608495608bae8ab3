// Simulation model of the ASAP7 fakeram7_128x64 macro (128 words of 64 bits)
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int unsigned WORDS = 128;
  localparam int unsigned BITS = 64;

  logic [BITS-1:0] mem[WORDS];

  // The liberty view gives read data only for a read cycle, so after a write
  // we drive unknown data. Anything that needs the last read word must hold it.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  control_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));
`endif

endmodule
