// Random test of the RAM wrapper against a reference array, and of the reset synchronizer
module tb_wrappers #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned STAGES = 2,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit EXPECT_MACRO = WIDTH * DEPTH > 4096;
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 5000;

  logic              clk;
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic              async_rst_n;
  logic              rst_n_sync;

  ajr_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  ajr_reset_sync #(
      .STAGES(STAGES)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (async_rst_n),
      .rst_n_sync(rst_n_sync)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Random word of any width
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] wide;
    wide = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      wide = {wide[WIDTH-1:0], $urandom()};
    end
    return wide[WIDTH-1:0];
  endfunction

  // RAM reference and checks
  logic        [WIDTH-1:0] ref_mem           [DEPTH];
  bit                      ref_written       [DEPTH];
  bit                      have_read = 1'b0;
  logic        [WIDTH-1:0] last_read;
  int unsigned             last_row = 0;
  int unsigned             reads_checked = 0;
  int unsigned             blanks_checked = 0;
  int unsigned             writes_done = 0;
  bit                      ram_done = 1'b0;

  // Inputs change at the falling edge and rdata is checked at the next one
  task automatic ram_cycle(input bit do_en, input bit do_we, input logic [ADDR_W-1:0] a);
    logic [WIDTH-1:0] word;
    word = random_word();
    en = do_en;
    we = do_we;
    addr = a;
    wdata = word;
    @(posedge clk);
    @(negedge clk);
    if (do_en && !do_we) begin
      if (ref_written[a]) begin
        if (rdata !== ref_mem[a]) begin
          fail($sformatf("read of word %0d gave %h, expected %h", a, rdata, ref_mem[a]));
        end
        reads_checked++;
      end
      last_read = rdata;
      last_row = a / MACRO_WORDS;
      have_read = 1'b1;
    end else if (EXPECT_MACRO && do_en && have_read && a / MACRO_WORDS == last_row) begin
      // The macros give no read data after a write, and the wrapper must not
      // cover that with an old word. A write to another row leaves the row
      // that was read untouched, so only writes to that row are checked.
      if (rdata === last_read) begin
        fail($sformatf("read data after a write still shows the last read word %h", rdata));
      end
      blanks_checked++;
    end
    if (do_en && do_we) begin
      ref_mem[a] = word;
      ref_written[a] = 1'b1;
      writes_done++;
    end
  endtask

  function automatic logic [ADDR_W-1:0] random_address(input logic [ADDR_W-1:0] recent);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 30) begin
      return recent;
    end else if (pick < 40) begin
      return ADDR_W'(DEPTH - 1);
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin : ram_stimulus
    logic [ADDR_W-1:0] recent;
    int unsigned pick;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    recent = '0;
    @(negedge clk);

    // Fill every word once so that most reads can be checked
    for (int a = 0; a < DEPTH; a++) begin
      ram_cycle(1'b1, 1'b1, ADDR_W'(a));
    end

    for (int n = 0; n < CYCLES; n++) begin
      pick   = $urandom_range(99);
      recent = random_address(recent);
      if (pick < 15) begin
        ram_cycle(1'b0, 1'($urandom_range(1)), recent);
      end else if (pick < 55) begin
        ram_cycle(1'b1, 1'b1, recent);
      end else begin
        ram_cycle(1'b1, 1'b0, recent);
      end
    end

    ram_cycle(1'b0, 1'b0, '0);
    ram_done = 1'b1;
  end

  // Storage check, once at the end, against the flops or the macro tiles
  event check_storage;
  int unsigned words_checked = 0;

  if (EXPECT_MACRO) begin : g_macro_storage
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_col
        always @(check_storage) begin
          logic [COLUMNS*MACRO_BITS-1:0] padded;
          for (int w = 0; w < MACRO_WORDS; w++) begin
            int a;
            a = r * MACRO_WORDS + w;
            if (a < DEPTH && ref_written[a]) begin
              padded = (COLUMNS * MACRO_BITS)'(ref_mem[a]);
              if (u_ram.g_macros.g_row[r].g_col[c].u_macro.mem[w] !== padded[c*MACRO_BITS+:MACRO_BITS]) begin
                fail($sformatf(
                     "macro row %0d column %0d word %0d holds %h, expected %h",
                     r,
                     c,
                     w,
                     u_ram.g_macros.g_row[r].g_col[c].u_macro.mem[w],
                     padded[c*MACRO_BITS+:MACRO_BITS]
                     ));
              end
              words_checked++;
            end
          end
        end
      end
    end
  end else begin : g_flop_storage
    always @(check_storage) begin
      for (int a = 0; a < DEPTH; a++) begin
        if (ref_written[a]) begin
          if (u_ram.g_flops.mem[a] !== ref_mem[a]) begin
            fail($sformatf("word %0d holds %h, expected %h", a, u_ram.g_flops.mem[a], ref_mem[a]));
          end
          words_checked++;
        end
      end
    end
  end

  // Reset synchronizer model: flops clear at once, then count rising edges
  int unsigned edges_since_reset = 0;
  int unsigned sync_checks = 0;
  int unsigned releases_seen = 0;
  bit          sync_done = 0;
  bit          sync_armed = 0;

  always @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      edges_since_reset <= 0;
    end else if (edges_since_reset < STAGES) begin
      edges_since_reset <= edges_since_reset + 1;
    end
  end

  always @(negedge clk) begin
    if (sync_armed && rst_n_sync !== (edges_since_reset >= STAGES)) begin
      fail($sformatf(
           "synchronized reset %b after %0d edges of release", rst_n_sync, edges_since_reset));
    end
    if (sync_armed) sync_checks++;
  end

  always @(posedge rst_n_sync) begin
    releases_seen++;
  end

  // Reset changes land between clock edges, 2 or 3 units off each one
  task automatic reset_wait(input int unsigned edges);
    int unsigned offset;
    repeat (edges) @(posedge clk);
    offset = ($urandom_range(1) != 0) ? 2 : 3;
    #(offset);
  endtask

  initial begin : reset_stimulus
    async_rst_n = 1'b1;
    #1 async_rst_n = 1'b0;
    sync_armed = 1'b1;
    reset_wait(3);
    async_rst_n = 1'b1;
    for (int n = 0; n < 200; n++) begin
      reset_wait($urandom_range(STAGES + 4));
      async_rst_n = 1'b0;

      // Short pulses inside one cycle must still clear the output at once
      if ($urandom_range(3) == 0) begin
        #1;
        if (rst_n_sync !== 1'b0) fail("synchronized reset not asserted by a short pulse");
        #1 async_rst_n = 1'b1;
      end else begin
        #1;
        if (rst_n_sync !== 1'b0) fail("synchronized reset not asserted at once");
        reset_wait($urandom_range(1, 3));
        async_rst_n = 1'b1;
      end
    end
    reset_wait(STAGES + 2);
    sync_done = 1'b1;
  end

  initial begin : finish
    wait (ram_done && sync_done);
    ->check_storage;
    #1;
    $display("reads checked %0d, writes checked for no read data %0d, writes %0d, stored words checked %0d",
             reads_checked, blanks_checked, writes_done, words_checked);
    $display("reset checks %0d, releases %0d", sync_checks, releases_seen);
    if (reads_checked < CYCLES / 4 || (EXPECT_MACRO && blanks_checked < CYCLES / 16)) begin
      fail("too few read checks");
    end
    if (words_checked < DEPTH / 2) begin
      fail("too few stored words checked");
    end
    if (releases_seen < 100) begin
      fail("too few reset releases");
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
