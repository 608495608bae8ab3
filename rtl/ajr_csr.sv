// APB4 register block: global page, one page per physical lane, counters and interrupts.
// Every transfer takes one wait state. The first access cycle decodes the address, performs
// a write and registers the read data and error, and the second cycle completes the transfer.
// Per-lane counters and interrupt status live here, fed by one-cycle event pulses.
module ajr_csr #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    parameter type apb_req_t = ajr_pkg::ajr_apb_req_t,
    parameter type apb_rsp_t = ajr_pkg::ajr_apb_rsp_t,
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG)
) (
    input logic clk,
    input logic rst_n,

    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,

    output ajr_pkg::ajr_glob_cfg_t glob_cfg,
    input ajr_pkg::ajr_glob_stat_t glob_stat,
    input logic [ajr_pkg::NUM_IRQ-1:0] irq_event,

    output ajr_pkg::ajr_lane_cfg_t   [NUM_PHYS-1:0] lane_cfg,
    input  ajr_pkg::ajr_lane_stat_t  [NUM_PHYS-1:0] lane_stat,
    input  ajr_pkg::ajr_lane_event_t [NUM_PHYS-1:0] lane_event,

    output logic irq
);

  import ajr_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h414A_5258;
  localparam int unsigned NUM_COUNTERS = 6;
  localparam logic [APB_ADDR_W-1:0] LANE_BASE = 16'h1000;
  localparam int unsigned LANE_PAGE_W = 9;

  // Global offsets
  localparam logic [11:0] G_ID = 12'h000;
  localparam logic [11:0] G_BUILD = 12'h004;
  localparam logic [11:0] G_CTRL = 12'h008;
  localparam logic [11:0] G_MAP_SHADOW = 12'h00C;
  localparam logic [11:0] G_LANES_SHADOW = 12'h010;
  localparam logic [11:0] G_COMMIT = 12'h014;
  localparam logic [11:0] G_MAP_ACTIVE = 12'h018;
  localparam logic [11:0] G_LANES_ACTIVE = 12'h01C;
  localparam logic [11:0] G_IRQ_STATUS = 12'h020;
  localparam logic [11:0] G_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] G_GROUP_STATUS = 12'h028;
  localparam logic [11:0] G_FREQ_STATUS = 12'h02C;
  localparam logic [11:0] G_FREQ_CTRL = 12'h030;
  localparam logic [11:0] G_MASTER_STATUS = 12'h034;
  localparam logic [11:0] G_REPAIR_STATUS = 12'h038;
  localparam logic [11:0] G_REPAIR_TIMEOUT = 12'h03C;
  localparam logic [11:0] G_HEALTH_MSE = 12'h040;
  localparam logic [11:0] G_HEALTH_CFG = 12'h044;
  localparam logic [11:0] G_RSP_DROPPED = 12'h048;
  localparam logic [11:0] G_REPAIR_RELEASE = 12'h04C;
  localparam logic [11:0] G_EYE_CTRL = 12'h050;
  localparam logic [11:0] G_EYE_WINDOW = 12'h054;
  localparam logic [11:0] G_EYE_STATUS = 12'h058;
  localparam logic [11:0] G_REPAIR_HOLDOFF = 12'h05C;
  localparam logic [11:0] G_ACQ_TIMEOUT = 12'h060;
  localparam logic [11:0] G_EYE_BIN = 12'h100;

  // Lane offsets
  localparam logic [8:0] L_CTRL = 9'h000;
  localparam logic [8:0] L_STATUS = 9'h004;
  localparam logic [8:0] L_FE_OFFSET = 9'h008;
  localparam logic [8:0] L_FE_TRIM = 9'h00C;
  localparam logic [8:0] L_AGC_CFG = 9'h010;
  localparam logic [8:0] L_AGC_GAIN = 9'h014;
  localparam logic [8:0] L_CDR_CFG = 9'h018;
  localparam logic [8:0] L_CDR_STATUS = 9'h01C;
  localparam logic [8:0] L_BANK_CTRL = 9'h024;
  localparam logic [8:0] L_SHADOW_ALPHA = 9'h028;
  localparam logic [8:0] L_SHADOW_LEVELS = 9'h02C;
  localparam logic [8:0] L_ACTIVE_ALPHA = 9'h030;
  localparam logic [8:0] L_ACTIVE_LEVELS = 9'h034;
  localparam logic [8:0] L_ADAPT_CFG = 9'h038;
  localparam logic [8:0] L_SHADOW_TAP = 9'h040;
  localparam logic [8:0] L_ACTIVE_TAP = 9'h080;
  localparam logic [8:0] L_CNT_BASE = 9'h0C0;
  localparam logic [8:0] L_CNT_CTRL = 9'h0D8;
  localparam logic [8:0] L_MSE = 9'h0E0;
  localparam logic [8:0] L_DESKEW = 9'h0E4;
  localparam logic [8:0] L_HUNT = 9'h0E8;

  // Reset values
  localparam logic [31:0] CTRL_RESET = 32'h0;
  localparam logic [31:0] FREQ_CTRL_RESET = 32'h0000_080F;
  localparam logic [31:0] REPAIR_TIMEOUT_RESET = 32'h0000_4000;
  localparam logic [31:0] HEALTH_MSE_RESET = 32'(MSE_THRESH_DEFAULT);
  localparam logic [31:0] HEALTH_CFG_RESET = {
    CLOSED_THRESH_DEFAULT,
    4'h0,
    BAD_MARKER_THRESH_DEFAULT,
    4'h0,
    BURST_THRESH_DEFAULT,
    4'h0,
    MSE_WINDOW_LOG2_DEFAULT
  };
  localparam logic [31:0] EYE_WINDOW_RESET = 32'h0000_0100;
  localparam logic [31:0] REPAIR_HOLDOFF_RESET = 32'(REPAIR_HOLDOFF_DEFAULT);
  localparam logic [31:0] ACQ_TIMEOUT_RESET = 32'(ACQ_TIMEOUT_DEFAULT);
  localparam logic [31:0] LANE_CTRL_RESET = 32'h0000_003E;
  localparam logic [31:0] FE_TRIM_RESET = 32'h0000_0080;
  localparam logic [31:0] AGC_CFG_RESET = 32'h0000_0423;
  localparam logic [31:0] CDR_CFG_RESET = 32'h0010_0A04;
  localparam logic [31:0] ADAPT_CFG_RESET = 32'h0100_000B;

  typedef enum logic [1:0] {
    ACCESS_OK,
    ACCESS_UNMAPPED,
    ACCESS_READ_ONLY
  } access_e;

  typedef struct packed {
    logic [31:0] ctrl;
    logic [31:0] map_shadow;
    logic [31:0] lanes_shadow;
    logic [31:0] irq_enable;
    logic [31:0] freq_ctrl;
    logic [31:0] repair_timeout;
    logic [31:0] health_mse;
    logic [31:0] health_cfg;
    logic [31:0] eye_ctrl;
    logic [31:0] eye_window;
    logic [31:0] repair_holdoff;
    logic [31:0] acq_timeout;
  } glob_regs_t;

  typedef struct packed {
    logic [31:0] ctrl;
    logic [31:0] fe_offset;
    logic [31:0] fe_trim;
    logic [31:0] agc_cfg;
    logic [31:0] cdr_cfg;
    logic [31:0] bank_ctrl;
    logic [31:0] adapt_cfg;
  } lane_regs_t;

  glob_regs_t glob_regs;
  lane_regs_t [NUM_PHYS-1:0] lane_regs;
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_PHYS-1:0][NUM_COUNTERS-1:0][CNT_W-1:0] counters;

  // Identity map for the build
  function automatic logic [31:0] identity_map();
    logic [31:0] map;
    map = '1;
    for (int l = 0; l < int'(CFG.NUM_LANES); l++) begin
      map[4*l+:4] = PHYS_W'(l);
    end
    return map;
  endfunction

  function automatic logic [31:0] merge_strobes(logic [31:0] old_value, logic [31:0] new_value,
                                                logic [3:0] strobes);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobes[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // Request capture. The request is registered in the setup phase, so the
  // decode in the access phase starts from flops instead of from the pins.
  // A transfer whose setup phase fell in reset is captured in its first
  // access cycle and takes one more wait state.
  // PPROT is accepted and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  apb_req_t req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic captured;
  logic access;
  logic write_access;
  logic pready_q;
  logic [31:0] prdata_q;
  logic pslverr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      captured <= 1'b0;
    end else if (pready_q) begin
      captured <= 1'b0;
    end else if (apb_req.psel && !captured) begin
      req_q <= apb_req;
      captured <= 1'b1;
    end
  end

  assign access = apb_req.psel && apb_req.penable && captured && !pready_q;
  assign write_access = access && req_q.pwrite;

  // Address decode
  logic in_lane_space;
  // Byte lanes within a word are not decoded
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_ADDR_W-1:0] lane_relative;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] lane_index;
  logic [8:0] lane_offset;
  logic [11:0] glob_offset;
  logic lane_exists;

  assign in_lane_space = req_q.paddr >= LANE_BASE;
  assign lane_relative = req_q.paddr - LANE_BASE;
  assign lane_index = lane_relative[LANE_PAGE_W+:4];
  assign lane_offset = {lane_relative[LANE_PAGE_W-1:2], 2'b00};
  assign glob_offset = {req_q.paddr[11:2], 2'b00};
  assign lane_exists = in_lane_space &&
      (lane_relative[APB_ADDR_W-1:LANE_PAGE_W] < (APB_ADDR_W - LANE_PAGE_W)'(NUM_PHYS));

  // Global read mux
  logic [31:0] glob_rdata;
  access_e glob_access;

  always_comb begin
    glob_rdata  = '0;
    glob_access = ACCESS_OK;
    unique case (glob_offset)
      G_ID: begin
        glob_rdata  = ID_VALUE;
        glob_access = ACCESS_READ_ONLY;
      end
      G_BUILD: begin
        glob_rdata[3:0] = 4'(CFG.NUM_LANES);
        glob_rdata[15:8] = 8'(CFG.P);
        glob_rdata[20:16] = 5'(CFG.NUM_TAPS);
        glob_rdata[27:24] = 4'(CFG.NUM_PRE);
        glob_access = ACCESS_READ_ONLY;
      end
      G_CTRL: glob_rdata = glob_regs.ctrl;
      G_MAP_SHADOW: glob_rdata = glob_regs.map_shadow;
      G_LANES_SHADOW: glob_rdata = glob_regs.lanes_shadow;
      G_COMMIT: glob_rdata = '0;
      G_MAP_ACTIVE: begin
        glob_rdata  = glob_stat.map_active;
        glob_access = ACCESS_READ_ONLY;
      end
      G_LANES_ACTIVE: begin
        glob_rdata[3:0] = glob_stat.lanes_active;
        glob_rdata[8] = glob_stat.commit_pending;
        glob_rdata[18:16] = glob_stat.commit_result;
        glob_access = ACCESS_READ_ONLY;
      end
      G_IRQ_STATUS: glob_rdata = 32'(irq_status);
      G_IRQ_ENABLE: glob_rdata = glob_regs.irq_enable;
      G_GROUP_STATUS: begin
        glob_rdata[0] = glob_stat.group_up;
        glob_rdata[23:12] = glob_stat.read_phase;
        glob_rdata[31:24] = glob_stat.expected_seq;
        glob_access = ACCESS_READ_ONLY;
      end
      G_FREQ_STATUS: begin
        glob_rdata = 32'(signed'(glob_stat.freq));
        glob_rdata[31:STEP_W] = '0;
        glob_access = ACCESS_READ_ONLY;
      end
      G_FREQ_CTRL: glob_rdata = glob_regs.freq_ctrl;
      G_MASTER_STATUS: begin
        glob_rdata[3:0] = glob_stat.master;
        glob_rdata[4] = glob_stat.master_valid;
        glob_rdata[5] = glob_stat.freq_valid;
        glob_access = ACCESS_READ_ONLY;
      end
      G_REPAIR_STATUS: begin
        glob_rdata[0] = glob_stat.repair_outstanding;
        glob_rdata[1] = glob_stat.repair_pending;
        glob_rdata[6:4] = glob_stat.repair_req.logical;
        glob_rdata[11:8] = glob_stat.repair_req.failed_phys;
        glob_rdata[15:12] = glob_stat.repair_req.spare_phys;
        glob_access = ACCESS_READ_ONLY;
      end
      G_REPAIR_TIMEOUT: glob_rdata = glob_regs.repair_timeout;
      G_HEALTH_MSE: glob_rdata = glob_regs.health_mse;
      G_HEALTH_CFG: glob_rdata = glob_regs.health_cfg;
      G_RSP_DROPPED: begin
        glob_rdata[CNT_W-1:0] = glob_stat.rsp_dropped;
        glob_access = ACCESS_READ_ONLY;
      end
      G_REPAIR_RELEASE: glob_rdata = '0;
      G_EYE_CTRL: glob_rdata = glob_regs.eye_ctrl;
      G_EYE_WINDOW: glob_rdata = glob_regs.eye_window;
      G_EYE_STATUS: begin
        glob_rdata[0] = glob_stat.eye_busy;
        glob_rdata[1] = glob_stat.eye_done;
        glob_access   = ACCESS_READ_ONLY;
      end
      G_REPAIR_HOLDOFF: glob_rdata = glob_regs.repair_holdoff;
      G_ACQ_TIMEOUT: glob_rdata = glob_regs.acq_timeout;
      default: begin
        if (glob_offset >= G_EYE_BIN && glob_offset < G_EYE_BIN + 12'(4 * EYE_BINS)) begin
          glob_rdata  = 32'(glob_stat.eye_bins[glob_offset[7:2]]);
          glob_access = ACCESS_READ_ONLY;
        end else begin
          glob_access = ACCESS_UNMAPPED;
        end
      end
    endcase
  end

  // Lane read mux
  logic [31:0] lane_rdata;
  access_e lane_access;

  logic [3:0] tap_index;

  assign tap_index = lane_offset[5:2];

  always_comb begin
    ajr_lane_stat_t stat;
    lane_regs_t regs;
    stat = lane_stat[0];
    regs = lane_regs[0];
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      if (lane_index == 4'(p)) begin
        stat = lane_stat[p];
        regs = lane_regs[p];
      end
    end
    lane_rdata  = '0;
    lane_access = ACCESS_OK;
    unique case (lane_offset)
      L_CTRL: lane_rdata = regs.ctrl;
      L_STATUS: begin
        lane_rdata[0] = stat.signal_detect;
        lane_rdata[1] = stat.cdr_lock;
        lane_rdata[2] = stat.marker_lock;
        lane_rdata[3] = stat.aligned && stat.marker_lock;
        lane_rdata[4] = stat.failed;
        lane_rdata[5] = stat.master;
        lane_rdata[6] = stat.good;
        lane_rdata[7] = stat.skew_error;
        lane_rdata[8] = stat.reserved;
        lane_rdata[11:9] = stat.train_state;
        lane_rdata[15:12] = stat.marker_id;
        lane_rdata[16] = stat.phase_alarm;
        lane_rdata[17] = stat.quality_alarm;
        lane_rdata[18] = stat.acq_failed;
        lane_access = ACCESS_READ_ONLY;
      end
      L_FE_OFFSET: lane_rdata = regs.fe_offset;
      L_FE_TRIM: lane_rdata = regs.fe_trim;
      L_AGC_CFG: lane_rdata = regs.agc_cfg;
      L_AGC_GAIN: begin
        lane_rdata[GAIN_W-1:0] = stat.agc_gain;
        lane_access = ACCESS_READ_ONLY;
      end
      L_CDR_CFG: lane_rdata = regs.cdr_cfg;
      L_CDR_STATUS: begin
        lane_rdata[PI_W-1:0] = stat.pi_code;
        lane_rdata[31:8] = stat.integrator;
        lane_access = ACCESS_READ_ONLY;
      end
      L_BANK_CTRL: begin
        lane_rdata[0] = regs.bank_ctrl[0];
        lane_rdata[8] = stat.active_sel;
        lane_rdata[9] = stat.swap_pending;
      end
      L_SHADOW_ALPHA: lane_rdata[ALPHA_W-1:0] = stat.shadow.alpha;
      L_SHADOW_LEVELS: lane_rdata = stat.shadow.levels;
      L_ACTIVE_ALPHA: begin
        lane_rdata[ALPHA_W-1:0] = stat.active.alpha;
        lane_access = ACCESS_READ_ONLY;
      end
      L_ACTIVE_LEVELS: begin
        lane_rdata  = stat.active.levels;
        lane_access = ACCESS_READ_ONLY;
      end
      L_ADAPT_CFG: lane_rdata = regs.adapt_cfg;
      L_CNT_CTRL: lane_rdata = '0;
      L_MSE: begin
        lane_rdata[MSE_W-1:0] = stat.mse;
        lane_access = ACCESS_READ_ONLY;
      end
      L_DESKEW: begin
        lane_rdata[7:0] = stat.deskew_delay;
        lane_access = ACCESS_READ_ONLY;
      end
      L_HUNT: begin
        lane_rdata[3:0] = stat.hunt_id;
        lane_rdata[4] = stat.hunt_id_valid;
        lane_access = ACCESS_READ_ONLY;
      end
      default: begin
        if (lane_offset >= L_SHADOW_TAP && lane_offset < L_SHADOW_TAP + 9'(4 * CFG.NUM_TAPS)) begin
          lane_rdata[TAP_W-1:0] = stat.shadow.taps[tap_index];
        end else if (lane_offset >= L_ACTIVE_TAP &&
                     lane_offset < L_ACTIVE_TAP + 9'(4 * CFG.NUM_TAPS)) begin
          lane_rdata[TAP_W-1:0] = stat.active.taps[tap_index];
          lane_access = ACCESS_READ_ONLY;
        end else if (lane_offset >= L_CNT_BASE &&
                     lane_offset < L_CNT_BASE + 9'(4 * NUM_COUNTERS)) begin
          lane_rdata[CNT_W-1:0] = counters_of_lane(lane_index, 3'(lane_offset[4:2]));
          lane_access = ACCESS_READ_ONLY;
        end else begin
          lane_access = ACCESS_UNMAPPED;
        end
      end
    endcase
  end

  function automatic logic [CNT_W-1:0] counters_of_lane(logic [3:0] lane, logic [2:0] index);
    logic [CNT_W-1:0] value;
    value = '0;
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      for (int c = 0; c < int'(NUM_COUNTERS); c++) begin
        if (lane == 4'(p) && index == 3'(c)) value = counters[p][c];
      end
    end
    return value;
  endfunction

  // Response of this access
  logic [31:0] access_rdata;
  access_e access_kind;
  logic access_error;

  always_comb begin
    if (!in_lane_space) begin
      access_rdata = glob_rdata;
      access_kind  = glob_access;
    end else if (lane_exists) begin
      access_rdata = lane_rdata;
      access_kind  = lane_access;
    end else begin
      access_rdata = '0;
      access_kind  = ACCESS_UNMAPPED;
    end
  end

  assign access_error = (access_kind == ACCESS_UNMAPPED) ||
      (req_q.pwrite && access_kind == ACCESS_READ_ONLY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= access;
      if (access) begin
        prdata_q  <= (req_q.pwrite || access_error) ? '0 : access_rdata;
        pslverr_q <= access_error;
      end else begin
        prdata_q  <= '0;
        pslverr_q <= 1'b0;
      end
    end
  end

  always_comb begin
    apb_rsp = '0;
    apb_rsp.pready = pready_q;
    apb_rsp.prdata = prdata_q;
    apb_rsp.pslverr = pslverr_q;
  end

  // Register writes
  logic glob_write;
  logic [NUM_PHYS-1:0] lane_write;

  assign glob_write = write_access && !in_lane_space && !access_error;

  always_comb begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      lane_write[p] = write_access && lane_exists && !access_error && lane_index == 4'(p);
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glob_regs.ctrl <= CTRL_RESET;
      glob_regs.map_shadow <= identity_map();
      glob_regs.lanes_shadow <= 32'(CFG.NUM_LANES);
      glob_regs.irq_enable <= '0;
      glob_regs.freq_ctrl <= FREQ_CTRL_RESET;
      glob_regs.repair_timeout <= REPAIR_TIMEOUT_RESET;
      glob_regs.health_mse <= HEALTH_MSE_RESET;
      glob_regs.health_cfg <= HEALTH_CFG_RESET;
      glob_regs.eye_ctrl <= '0;
      glob_regs.eye_window <= EYE_WINDOW_RESET;
      glob_regs.repair_holdoff <= REPAIR_HOLDOFF_RESET;
      glob_regs.acq_timeout <= ACQ_TIMEOUT_RESET;
    end else begin
      glob_regs.eye_ctrl[0] <= 1'b0;
      if (glob_write) begin
        unique case (glob_offset)
          G_CTRL:
          glob_regs.ctrl <= merge_strobes(glob_regs.ctrl, req_q.pwdata, req_q.pstrb) & 32'h7;
          G_MAP_SHADOW:
          glob_regs.map_shadow <= merge_strobes(glob_regs.map_shadow, req_q.pwdata, req_q.pstrb);
          G_LANES_SHADOW:
          glob_regs.lanes_shadow <= merge_strobes(
              glob_regs.lanes_shadow, req_q.pwdata, req_q.pstrb
          ) & 32'hF;
          G_IRQ_ENABLE:
          glob_regs.irq_enable <= merge_strobes(
              glob_regs.irq_enable, req_q.pwdata, req_q.pstrb
          ) & 32'((1 << NUM_IRQ) - 1);
          G_FREQ_CTRL:
          glob_regs.freq_ctrl <= merge_strobes(
              glob_regs.freq_ctrl, req_q.pwdata, req_q.pstrb
          ) & 32'h0F0F;
          G_REPAIR_TIMEOUT:
          glob_regs.repair_timeout <= merge_strobes(
              glob_regs.repair_timeout, req_q.pwdata, req_q.pstrb
          ) & 32'hFFFF;
          G_HEALTH_MSE:
          glob_regs.health_mse <= merge_strobes(
              glob_regs.health_mse, req_q.pwdata, req_q.pstrb
          ) & 32'hFFFF;
          G_HEALTH_CFG:
          glob_regs.health_cfg <= merge_strobes(
              glob_regs.health_cfg, req_q.pwdata, req_q.pstrb
          ) & 32'hFF0F_0F0F;
          G_EYE_CTRL:
          glob_regs.eye_ctrl <= merge_strobes(
              glob_regs.eye_ctrl, req_q.pwdata, req_q.pstrb
          ) & 32'hF1;
          G_EYE_WINDOW:
          glob_regs.eye_window <= merge_strobes(
              glob_regs.eye_window, req_q.pwdata, req_q.pstrb
          ) & 32'hFFFF;
          G_REPAIR_HOLDOFF:
          glob_regs.repair_holdoff <= merge_strobes(
              glob_regs.repair_holdoff, req_q.pwdata, req_q.pstrb
          ) & 32'hFFFF;
          G_ACQ_TIMEOUT:
          glob_regs.acq_timeout <= merge_strobes(
              glob_regs.acq_timeout, req_q.pwdata, req_q.pstrb
          ) & 32'hFFFF;
          default: ;
        endcase
      end
    end
  end

  // Commit and release pulses
  logic commit_pulse;
  logic release_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pulse  <= 1'b0;
      release_pulse <= 1'b0;
    end else begin
      commit_pulse <= glob_write && glob_offset == G_COMMIT && req_q.pstrb[0] && req_q.pwdata[0];
      release_pulse <= glob_write && glob_offset == G_REPAIR_RELEASE && req_q.pstrb[0] &&
          req_q.pwdata[0];
    end
  end

  // Lane registers
  ajr_bank_wr_t [NUM_PHYS-1:0] bank_wr;
  logic [NUM_PHYS-1:0] bank_commit;
  logic [NUM_PHYS-1:0] cnt_clear;

  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_lane_regs
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_regs[p].ctrl <= LANE_CTRL_RESET;
        lane_regs[p].fe_offset <= '0;
        lane_regs[p].fe_trim <= FE_TRIM_RESET;
        lane_regs[p].agc_cfg <= AGC_CFG_RESET;
        lane_regs[p].cdr_cfg <= CDR_CFG_RESET;
        lane_regs[p].bank_ctrl <= '0;
        lane_regs[p].adapt_cfg <= ADAPT_CFG_RESET;
        bank_wr[p] <= '0;
        bank_commit[p] <= 1'b0;
        cnt_clear[p] <= 1'b0;
      end else begin
        bank_wr[p] <= '0;
        bank_commit[p] <= 1'b0;
        cnt_clear[p] <= 1'b0;
        if (lane_write[p]) begin
          unique case (lane_offset)
            L_CTRL:
            lane_regs[p].ctrl <= merge_strobes(
                lane_regs[p].ctrl, req_q.pwdata, req_q.pstrb
            ) & 32'h3F;
            L_FE_OFFSET:
            lane_regs[p].fe_offset <= merge_strobes(
                lane_regs[p].fe_offset, req_q.pwdata, req_q.pstrb
            ) & 32'hFF;
            L_FE_TRIM:
            lane_regs[p].fe_trim <= merge_strobes(
                lane_regs[p].fe_trim, req_q.pwdata, req_q.pstrb
            ) & 32'hFF;
            L_AGC_CFG:
            lane_regs[p].agc_cfg <= merge_strobes(
                lane_regs[p].agc_cfg, req_q.pwdata, req_q.pstrb
            ) & 32'h0FFF;
            L_CDR_CFG:
            lane_regs[p].cdr_cfg <= merge_strobes(
                lane_regs[p].cdr_cfg, req_q.pwdata, req_q.pstrb
            ) & 32'h00FF_0F0F;
            L_BANK_CTRL: begin
              lane_regs[p].bank_ctrl <= merge_strobes(
                  lane_regs[p].bank_ctrl, req_q.pwdata, req_q.pstrb
              ) & 32'h1;
              bank_commit[p] <= req_q.pstrb[0] && req_q.pwdata[1];
            end
            L_SHADOW_ALPHA: begin
              bank_wr[p].valid <= req_q.pstrb[0];
              bank_wr[p].kind <= BANK_WR_ALPHA;
              bank_wr[p].index <= '0;
              bank_wr[p].data <= merge_strobes(
                  32'(lane_stat[p].shadow.alpha), req_q.pwdata, req_q.pstrb
              );
            end
            L_SHADOW_LEVELS: begin
              bank_wr[p].valid <= |req_q.pstrb;
              bank_wr[p].kind <= BANK_WR_LEVELS;
              bank_wr[p].index <= '0;
              bank_wr[p].data <= merge_strobes(
                  lane_stat[p].shadow.levels, req_q.pwdata, req_q.pstrb
              );
            end
            L_ADAPT_CFG:
            lane_regs[p].adapt_cfg <= merge_strobes(
                lane_regs[p].adapt_cfg, req_q.pwdata, req_q.pstrb
            ) & 32'hFFFF_000F;
            L_CNT_CTRL: cnt_clear[p] <= req_q.pstrb[0] && req_q.pwdata[0];
            default: begin
              if (lane_offset >= L_SHADOW_TAP &&
                  lane_offset < L_SHADOW_TAP + 9'(4 * CFG.NUM_TAPS)) begin
                bank_wr[p].valid <= req_q.pstrb[0];
                bank_wr[p].kind  <= BANK_WR_TAP;
                bank_wr[p].index <= tap_index;
                bank_wr[p].data  <= 32'(req_q.pwdata[TAP_W-1:0]);
              end
            end
          endcase
        end
      end
    end

    // Counters, saturating, clear wins
    for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
      logic increment;

      assign increment = lane_event[p][NUM_COUNTERS-1-c];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counters[p][c] <= '0;
        end else if (cnt_clear[p]) begin
          counters[p][c] <= '0;
        end else if (increment && counters[p][c] != '1) begin
          counters[p][c] <= counters[p][c] + 1'b1;
        end
      end
    end

    // Configuration out
    always_comb begin
      lane_cfg[p] = '0;
      lane_cfg[p].soft_reset = lane_regs[p].ctrl[0];
      lane_cfg[p].agc_en = lane_regs[p].ctrl[1];
      lane_cfg[p].cdr_en = lane_regs[p].ctrl[2];
      lane_cfg[p].lms_en = lane_regs[p].ctrl[3];
      lane_cfg[p].level_adapt_en = lane_regs[p].ctrl[4];
      lane_cfg[p].train_en = lane_regs[p].ctrl[5];
      lane_cfg[p].fe_offset = lane_regs[p].fe_offset[OFFSET_W-1:0];
      lane_cfg[p].fe_gain_trim = lane_regs[p].fe_trim[TRIM_W-1:0];
      lane_cfg[p].agc_target = lane_regs[p].agc_cfg[7:0];
      lane_cfg[p].agc_shift = lane_regs[p].agc_cfg[11:8];
      lane_cfg[p].cdr_kp_shift = lane_regs[p].cdr_cfg[3:0];
      lane_cfg[p].cdr_ki_shift = lane_regs[p].cdr_cfg[11:8];
      lane_cfg[p].cdr_lock_thresh = lane_regs[p].cdr_cfg[23:16];
      lane_cfg[p].lms_shift = lane_regs[p].adapt_cfg[3:0];
      lane_cfg[p].swap_interval = lane_regs[p].adapt_cfg[31:16];
      lane_cfg[p].bank_sw_own = lane_regs[p].bank_ctrl[0];
      lane_cfg[p].bank_commit = bank_commit[p];
      lane_cfg[p].bank_wr = bank_wr[p];
      lane_cfg[p].cnt_clear = cnt_clear[p];
    end
  end

  // Global configuration out
  always_comb begin
    glob_cfg = '0;
    glob_cfg.bond_en = glob_regs.ctrl[0];
    glob_cfg.repair_en = glob_regs.ctrl[1];
    glob_cfg.freq_share_en = glob_regs.ctrl[2];
    glob_cfg.map_shadow = glob_regs.map_shadow;
    glob_cfg.lanes_shadow = glob_regs.lanes_shadow[3:0];
    glob_cfg.commit = commit_pulse;
    glob_cfg.pref_master = glob_regs.freq_ctrl[3:0];
    glob_cfg.transfer_shift = glob_regs.freq_ctrl[11:8];
    glob_cfg.repair_timeout = glob_regs.repair_timeout[15:0];
    glob_cfg.repair_release = release_pulse;
    glob_cfg.mse_thresh = glob_regs.health_mse[MSE_W-1:0];
    glob_cfg.mse_window_log2 = glob_regs.health_cfg[3:0];
    glob_cfg.burst_err_thresh = 8'(glob_regs.health_cfg[11:8]);
    glob_cfg.bad_marker_thresh = glob_regs.health_cfg[19:16];
    glob_cfg.closed_thresh = glob_regs.health_cfg[31:24];
    glob_cfg.repair_holdoff = glob_regs.repair_holdoff[15:0];
    glob_cfg.acq_timeout = glob_regs.acq_timeout[15:0];
    glob_cfg.eye_start = glob_regs.eye_ctrl[0];
    glob_cfg.eye_lane = glob_regs.eye_ctrl[7:4];
    glob_cfg.eye_window = glob_regs.eye_window[15:0];
  end

  // Interrupt status, a new event wins over a clear
  logic [NUM_IRQ-1:0] irq_clear;
  // Bits above the causes are ignored by design
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] irq_clear_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign irq_clear_word = merge_strobes('0, req_q.pwdata, req_q.pstrb);
  assign irq_clear = (glob_write && glob_offset == G_IRQ_STATUS) ? irq_clear_word[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_event;
      irq <= |(((irq_status & ~irq_clear) | irq_event) & glob_regs.irq_enable[NUM_IRQ-1:0]);
    end
  end

`ifndef SYNTHESIS
  // Transfer completes one cycle after the access starts
  property p_one_wait_state;
    @(posedge clk) disable iff (!rst_n) access |=> pready_q;
  endproperty
  assert property (p_one_wait_state);

  property p_ready_one_cycle;
    @(posedge clk) disable iff (!rst_n) pready_q |=> !pready_q;
  endproperty
  assert property (p_ready_one_cycle);

  property p_no_error_without_ready;
    @(posedge clk) disable iff (!rst_n) !pready_q |-> !pslverr_q;
  endproperty
  assert property (p_no_error_without_ready);
`endif

endmodule
