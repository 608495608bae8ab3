// Fixture of the test runner's own tests
module tb_runner (
    input logic clk,
    input logic trip
);

  a_no_trip :
  assert property (@(posedge clk) !trip);

endmodule
