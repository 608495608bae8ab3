// Single-port RAM wrapper. Arrays of more than 4,096 bits are tiled from
// 128x64 macros in width and depth, smaller ones are built from flops. A read
// returns its word on rdata in the next cycle only. In every other cycle rdata
// is undefined, and the macro models drive it unknown after a write, so a
// user that needs the word for longer keeps it in its own register.
module ajr_ram_1rw #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_LIMIT_BITS;

  // Macro geometry
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_BITS;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [    PADDED_W-1:0] wdata_padded;
    logic [    PADDED_W-1:0] row_rdata    [ROWS];
    logic [        ROWS-1:0] row_en;

    assign wdata_padded = PADDED_W'(wdata);

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_macro_row
      assign macro_addr = MACRO_ADDR_W'(addr);
    end

    // Row decode and select
    if (ROWS == 1) begin : g_one_row
      assign row_en = en;
      assign rdata  = row_rdata[0][WIDTH-1:0];
    end else begin : g_row_select
      logic [ROW_W-1:0] row;
      logic [ROW_W-1:0] row_q;
      logic             read;

      assign row  = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
      assign read = en && !we;

      for (genvar r = 0; r < ROWS; r++) begin : g_row_en
        assign row_en[r] = en && (row == ROW_W'(r));
      end

      // Row of the last read
      always_ff @(posedge clk) begin
        if (read) begin
          row_q <= row;
        end
      end

      always_comb begin
        rdata = row_rdata[0][WIDTH-1:0];
        for (int r = 1; r < ROWS; r++) begin
          if (row_q == ROW_W'(r)) begin
            rdata = row_rdata[r][WIDTH-1:0];
          end
        end
      end
    end

    // Macro array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_col
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (row_en[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_BITS+:MACRO_BITS]),
            .rd_out (row_rdata[r][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

  end

`ifndef SYNTHESIS
  initial begin
    if (DEPTH < 2) $fatal(1, "ajr_ram_1rw needs a depth of at least 2");
    if (WIDTH < 1) $fatal(1, "ajr_ram_1rw needs a width of at least 1");
  end

  control_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));

  address_in_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);
`endif

endmodule
