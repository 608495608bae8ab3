// Lane register routing: each lane's CTRL, CDR_CFG and counter clear land on
// that lane's configuration only
module tb_mutant_csr_lanes;
  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = AJR_CFG_DEFAULT;
  localparam int unsigned NUM_PHYS = ajr_num_phys(CFG);
  localparam logic [15:0] LANE_BASE = 16'h1000;
  localparam logic [15:0] LANE_STRIDE = 16'h0200;
  localparam logic [15:0] LANE_CTRL = 16'h000;
  localparam logic [15:0] CDR_CFG = 16'h018;
  localparam logic [15:0] CNT_CTRL = 16'h0D8;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;
  ajr_apb_req_t apb_req;
  ajr_apb_rsp_t apb_rsp;
  ajr_glob_cfg_t glob_cfg;
  ajr_glob_stat_t glob_stat;
  ajr_lane_cfg_t [NUM_PHYS-1:0] lane_cfg;
  ajr_lane_stat_t [NUM_PHYS-1:0] lane_stat;
  ajr_lane_event_t [NUM_PHYS-1:0] lane_event;
  logic irq;
  int errors = 0;
  int cycle = 0;

  ajr_csr #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .glob_cfg  (glob_cfg),
      .glob_stat (glob_stat),
      .irq_event ('0),
      .lane_cfg  (lane_cfg),
      .lane_stat (lane_stat),
      .lane_event(lane_event),
      .irq       (irq)
  );

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Clear pulses seen per lane since the last look
  int clears[NUM_PHYS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PHYS; p++) begin
      if (rst_n && lane_cfg[p].cnt_clear) begin
        clears[p]++;
      end
    end
  end

  task automatic apb_write(logic [15:0] address, logic [31:0] data);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = address;
    apb_req.pwdata = data;
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    do @(posedge clk); while (!apb_rsp.pready);
    @(negedge clk);
    apb_req = '0;
  endtask

  function automatic logic [15:0] lane_address(int lane, logic [15:0] offset);
    return LANE_BASE + 16'(lane) * LANE_STRIDE + offset;
  endfunction

  function automatic void expect_equal(string what, int lane, longint actual, longint expected);
    if (actual != expected) begin
      $error("lane %0d %s: got 0x%0h, expected 0x%0h", lane, what, actual, expected);
      errors++;
    end
  endfunction

  // Distinct values per lane within each field's width
  function automatic logic [31:0] ctrl_value(int lane);
    return 32'((lane * 5 + 3) % 64) & ~32'h1;
  endfunction

  function automatic logic [31:0] cdr_value(int lane);
    return {8'h00, 8'(17 * lane + 9), 4'h0, 4'(lane + 2), 4'h0, 4'(11 - lane)};
  endfunction

  initial begin
    apb_req = '0;
    glob_stat = '0;
    lane_stat = '0;
    lane_event = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int p = 0; p < NUM_PHYS; p++) begin
      apb_write(lane_address(p, LANE_CTRL), ctrl_value(p));
      apb_write(lane_address(p, CDR_CFG), cdr_value(p));
    end
    repeat (2) @(posedge clk);

    for (int p = 0; p < NUM_PHYS; p++) begin
      logic [31:0] ctrl;
      logic [31:0] cdr;
      ctrl = ctrl_value(p);
      cdr  = cdr_value(p);
      expect_equal("soft_reset", p, lane_cfg[p].soft_reset, ctrl[0]);
      expect_equal("agc_en", p, lane_cfg[p].agc_en, ctrl[1]);
      expect_equal("cdr_en", p, lane_cfg[p].cdr_en, ctrl[2]);
      expect_equal("lms_en", p, lane_cfg[p].lms_en, ctrl[3]);
      expect_equal("level_adapt_en", p, lane_cfg[p].level_adapt_en, ctrl[4]);
      expect_equal("train_en", p, lane_cfg[p].train_en, ctrl[5]);
      expect_equal("cdr_kp_shift", p, lane_cfg[p].cdr_kp_shift, cdr[3:0]);
      expect_equal("cdr_ki_shift", p, lane_cfg[p].cdr_ki_shift, cdr[11:8]);
      expect_equal("cdr_lock_thresh", p, lane_cfg[p].cdr_lock_thresh, cdr[23:16]);
    end

    // One counter clear per lane, seen on that lane alone
    for (int p = 0; p < NUM_PHYS; p++) begin
      for (int q = 0; q < NUM_PHYS; q++) begin
        clears[q] = 0;
      end
      apb_write(lane_address(p, CNT_CTRL), 32'h1);
      repeat (4) @(posedge clk);
      for (int q = 0; q < NUM_PHYS; q++) begin
        expect_equal("counter clear pulses", q, clears[q], (q == p) ? 1 : 0);
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1);
  end

endmodule
