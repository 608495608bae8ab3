// Register block with flat ports and a fixed status pattern for the header test
module tb_csr_dut
  import ajr_pkg::*;
#(
    localparam ajr_cfg_t CFG = AJR_CFG_DEFAULT,
    localparam int unsigned NUM_PHYS = ajr_num_phys(CFG)
) (
    input logic clk,
    input logic rst_n,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,
    output logic        irq,

    input logic [NUM_IRQ-1:0] irq_event,
    input logic [NUM_PHYS*6-1:0] lane_event_flat,

    output logic                commit,
    output logic [NUM_PHYS-1:0] bank_commit,
    output logic [NUM_PHYS-1:0] bank_wr_valid,
    output logic [NUM_PHYS-1:0] soft_reset,
    output logic [        31:0] last_bank_wr_data,
    output logic [         3:0] last_bank_wr_index,
    output logic [         1:0] last_bank_wr_kind,
    output logic [         7:0] closed_thresh,
    output logic [         7:0] energy_limit,
    output logic [         7:0] excursion_limit,
    output logic [        15:0] repair_holdoff,
    output logic [        15:0] acq_timeout,
    output logic [        15:0] quality_limit
);

  ajr_apb_req_t apb_req;
  ajr_apb_rsp_t apb_rsp;
  ajr_glob_cfg_t glob_cfg;
  ajr_glob_stat_t glob_stat;
  ajr_lane_cfg_t [NUM_PHYS-1:0] lane_cfg;
  ajr_lane_stat_t [NUM_PHYS-1:0] lane_stat;
  ajr_lane_event_t [NUM_PHYS-1:0] lane_event;

  always_comb begin
    apb_req = '0;
    apb_req.psel = psel;
    apb_req.penable = penable;
    apb_req.pwrite = pwrite;
    apb_req.paddr = paddr;
    apb_req.pwdata = pwdata;
    apb_req.pstrb = pstrb;
  end

  assign pready = apb_rsp.pready;
  assign prdata = apb_rsp.prdata;
  assign pslverr = apb_rsp.pslverr;
  assign lane_event = lane_event_flat;

  // Status pattern, mirrored in the harness
  always_comb begin
    glob_stat = '0;
    glob_stat.map_active = 32'h8765_4321;
    glob_stat.lanes_active = 4'd5;
    glob_stat.commit_result = COMMIT_DUP_ID;
    glob_stat.group_up = 1'b1;
    glob_stat.read_phase = 12'hABC;
    glob_stat.expected_seq = 8'h5A;
    glob_stat.freq = -22'sd3;
    glob_stat.master = 4'd6;
    glob_stat.master_valid = 1'b1;
    glob_stat.repair_outstanding = 1'b1;
    glob_stat.repair_req = '{logical: 3'd2, failed_phys: 4'd2, spare_phys: 4'd8, tag: 1'b0};
    glob_stat.eye_done = 1'b1;
    glob_stat.rsp_dropped = 16'h0123;
    for (int i = 0; i < int'(EYE_BINS); i++) begin
      glob_stat.eye_bins[i] = 16'(i * 3 + 1);
    end
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      lane_stat[p] = '0;
      lane_stat[p].cdr_lock = 1'b1;
      lane_stat[p].marker_lock = p[0];
      lane_stat[p].aligned = p[1];
      lane_stat[p].phase_alarm = p[2];
      lane_stat[p].quality_alarm = p[1];
      lane_stat[p].acq_failed = p[0];
      lane_stat[p].quality_timeout = p[0] ^ p[1];
      lane_stat[p].marker_id = 4'(p);
      lane_stat[p].agc_gain = 10'(p * 37 + 5);
      lane_stat[p].pi_code = 6'(p + 1);
      lane_stat[p].integrator = 24'(p * 1000);
      lane_stat[p].mse = 16'(16'h1000 + p);
      lane_stat[p].deskew_delay = 8'(p * 3);
      lane_stat[p].shadow.alpha = 8'(p + 100);
      lane_stat[p].shadow.levels = 32'h3010_F0D0 + 32'(p);
      lane_stat[p].active.alpha = 8'(p + 200);
      for (int t = 0; t < int'(MAX_TAPS); t++) begin
        lane_stat[p].shadow.taps[t] = 8'(p * 16 + t);
        lane_stat[p].active.taps[t] = 8'(p * 16 + t + 1);
      end
    end
  end

  ajr_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .glob_cfg(glob_cfg),
      .glob_stat(glob_stat),
      .irq_event(irq_event),
      .lane_cfg(lane_cfg),
      .lane_stat(lane_stat),
      .lane_event(lane_event),
      .irq(irq)
  );

  assign commit = glob_cfg.commit;
  assign closed_thresh = glob_cfg.closed_thresh;
  assign energy_limit = glob_cfg.energy_limit;
  assign excursion_limit = glob_cfg.excursion_limit;
  assign repair_holdoff = glob_cfg.repair_holdoff;
  assign acq_timeout = glob_cfg.acq_timeout;
  assign quality_limit = glob_cfg.quality_limit;

  always_comb begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      bank_commit[p] = lane_cfg[p].bank_commit;
      bank_wr_valid[p] = lane_cfg[p].bank_wr.valid;
      soft_reset[p] = lane_cfg[p].soft_reset;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      if (lane_cfg[p].bank_wr.valid) begin
        last_bank_wr_data  <= lane_cfg[p].bank_wr.data;
        last_bank_wr_index <= lane_cfg[p].bank_wr.index;
        last_bank_wr_kind  <= lane_cfg[p].bank_wr.kind;
      end
    end
  end

endmodule
