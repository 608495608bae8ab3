// Reset from unknown state on the one-lane build at P = 32: the registers
// start at x, and after reset every control output must be known
module tb_top_reset;

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(1, 32, 8);
  localparam int unsigned NUM_PHYS = ajr_num_phys(CFG);
  localparam int unsigned TDATA_W = CFG.NUM_LANES * CFG.P * SYM_W;
  localparam int unsigned PRE_RESET_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned TRAFFIC_BEATS = 2000;
  localparam int unsigned APB_TIMEOUT = 16;

  // Register windows that are read back after reset
  localparam logic [APB_ADDR_W-1:0] GLOBAL_END = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] LANE_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] LANE_STRIDE = 16'h0200;

  logic clk;
  logic rst_n = 1'b1;
  logic [NUM_PHYS-1:0] adc_valid = '0;
  logic [NUM_PHYS-1:0][CFG.P-1:0][ADC_W-1:0] adc_data = '0;
  logic [NUM_PHYS-1:0][PI_W-1:0] pi_code;
  logic [PI_W-1:0] ref_pi_code;
  logic m_axis_tvalid;
  logic [TDATA_W-1:0] m_axis_tdata;
  logic [CFG.NUM_LANES-1:0] m_axis_tuser;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;
  ajr_lane_status_t [NUM_PHYS-1:0] lm_status;
  logic lm_req_valid;
  logic lm_req_ready = 1'b1;
  ajr_remap_req_t lm_req;
  logic lm_rsp_valid = 1'b0;
  logic lm_rsp_ready;
  ajr_remap_rsp_t lm_rsp = '0;

  ajr_top_p32_l1 dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_data     (adc_data),
      .pi_code      (pi_code),
      .ref_pi_code  (ref_pi_code),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq),
      .lm_status    (lm_status),
      .lm_req_valid (lm_req_valid),
      .lm_req_ready (lm_req_ready),
      .lm_req       (lm_req),
      .lm_rsp_valid (lm_rsp_valid),
      .lm_rsp_ready (lm_rsp_ready),
      .lm_rsp       (lm_rsp)
  );

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // Every output but the payload (m_axis_tdata) and the read data, which is
  // checked on each read
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(pi_code)) names = {names, " pi_code"};
    if ($isunknown(ref_pi_code)) names = {names, " ref_pi_code"};
    if ($isunknown(m_axis_tvalid)) names = {names, " m_axis_tvalid"};
    if ($isunknown(m_axis_tuser)) names = {names, " m_axis_tuser"};
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(pslverr)) names = {names, " pslverr"};
    if ($isunknown(irq)) names = {names, " irq"};
    if ($isunknown(lm_status)) names = {names, " lm_status"};
    if ($isunknown(lm_req_valid)) names = {names, " lm_req_valid"};
    if ($isunknown(lm_req)) names = {names, " lm_req"};
    if ($isunknown(lm_rsp_ready)) names = {names, " lm_rsp_ready"};
    return names;
  endfunction

  int unsigned errors = 0;
  int unsigned checked_cycles = 0;
  int unsigned reads = 0;
  bit checking = 1'b0;

  // Random ADC words, so that the data path fills with known values
  task automatic drive_adc();
    for (int unsigned lane = 0; lane < NUM_PHYS; lane++) begin
      for (int unsigned i = 0; i < CFG.P; i++) begin
        adc_data[lane][i] <= ADC_W'($urandom);
      end
    end
  endtask

  always @(negedge clk) begin
    string names;
    if (checking) begin
      names = unknown_controls();
      checked_cycles++;
      if (names != "") begin
        errors++;
        if (errors <= 20) $error("cycle %0d after reset: unknown%s", checked_cycles, names);
      end
    end
  end

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address);
    int unsigned waited = 0;
    @(posedge clk);
    psel   <= 1'b1;
    paddr  <= address;
    pwrite <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < APB_TIMEOUT);
    if (pready !== 1'b1) begin
      errors++;
      $error("read of 0x%04h: no pready after %0d cycles", address, waited);
    end else if ($isunknown(prdata) || $isunknown(pslverr)) begin
      errors++;
      $error("read of 0x%04h: prdata %h pslverr %b", address, prdata, pslverr);
    end
    reads++;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    string names;
    adc_valid = '1;

    // Clocked without reset first, so the run is seen to start unknown
    repeat (PRE_RESET_CYCLES) begin
      @(posedge clk);
      drive_adc();
    end
    @(negedge clk);
    names = unknown_controls();
    if (names == "") begin
      errors++;
      $error("every control output is known before reset, so the run did not start from x");
    end else begin
      $display("before reset, unknown:%s", names);
    end

    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      drive_adc();
    end
    @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;

    repeat (TRAFFIC_BEATS) begin
      @(posedge clk);
      drive_adc();
    end

    // Read every word of the global window and of each lane's window
    for (int unsigned address = 0; address < GLOBAL_END; address += 4) begin
      apb_read(APB_ADDR_W'(address));
    end
    for (int unsigned lane = 0; lane < NUM_PHYS; lane++) begin
      for (int unsigned offset = 0; offset < LANE_STRIDE; offset += 4) begin
        apb_read(APB_ADDR_W'(LANE_BASE + lane * LANE_STRIDE + offset));
      end
    end

    @(negedge clk);
    checking = 1'b0;
    $display("%0d cycles checked after reset, %0d registers read, %0d errors", checked_cycles,
             reads, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
