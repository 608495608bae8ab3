// APB4 register block: global page, one page per physical lane, counters and interrupts.
// Every transfer takes one wait state. The setup phase registers the request with its decode,
// the first access cycle performs a write and registers the read data and error, and the second
// cycle completes the transfer.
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
  localparam logic [11:0] G_HEALTH_ENERGY = 12'h064;
  localparam logic [11:0] G_QUALITY_LIMIT = 12'h068;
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

  // Words of the global page up to the last eye bin, and of a lane page
  localparam int unsigned GLOB_WORDS = (int'(G_EYE_BIN) >> 2) + EYE_BINS;
  localparam int unsigned LANE_WORDS = (int'(L_HUNT) >> 2) + 1;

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
  localparam logic [31:0] HEALTH_ENERGY_RESET = {
    16'd0, ajr_excursion_limit_reset(CFG), ENERGY_LIMIT_DEFAULT
  };
  localparam logic [31:0] QUALITY_LIMIT_RESET = 32'(QUALITY_LIMIT_DEFAULT);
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
    logic [31:0] health_energy;
    logic [31:0] quality_limit;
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

  // Access kind of each word
  function automatic access_e glob_kind(logic [11:0] offset);
    unique case (offset)
      G_CTRL, G_MAP_SHADOW, G_LANES_SHADOW, G_COMMIT, G_IRQ_STATUS, G_IRQ_ENABLE, G_FREQ_CTRL,
      G_REPAIR_TIMEOUT, G_HEALTH_MSE, G_HEALTH_CFG, G_REPAIR_RELEASE, G_EYE_CTRL, G_EYE_WINDOW,
      G_REPAIR_HOLDOFF, G_ACQ_TIMEOUT, G_HEALTH_ENERGY, G_QUALITY_LIMIT:
      return ACCESS_OK;
      G_ID, G_BUILD, G_MAP_ACTIVE, G_LANES_ACTIVE, G_GROUP_STATUS, G_FREQ_STATUS, G_MASTER_STATUS,
      G_REPAIR_STATUS, G_RSP_DROPPED, G_EYE_STATUS:
      return ACCESS_READ_ONLY;
      default: begin
        if (offset >= G_EYE_BIN && offset < G_EYE_BIN + 12'(4 * EYE_BINS)) begin
          return ACCESS_READ_ONLY;
        end
        return ACCESS_UNMAPPED;
      end
    endcase
  endfunction

  function automatic access_e lane_kind(logic [8:0] offset);
    unique case (offset)
      L_CTRL, L_FE_OFFSET, L_FE_TRIM, L_AGC_CFG, L_CDR_CFG, L_BANK_CTRL, L_SHADOW_ALPHA,
      L_SHADOW_LEVELS, L_ADAPT_CFG, L_CNT_CTRL:
      return ACCESS_OK;
      L_STATUS, L_AGC_GAIN, L_CDR_STATUS, L_ACTIVE_ALPHA, L_ACTIVE_LEVELS, L_MSE, L_DESKEW, L_HUNT:
      return ACCESS_READ_ONLY;
      default: begin
        if (offset >= L_SHADOW_TAP && offset < L_SHADOW_TAP + 9'(4 * CFG.NUM_TAPS)) begin
          return ACCESS_OK;
        end
        if ((offset >= L_ACTIVE_TAP && offset < L_ACTIVE_TAP + 9'(4 * CFG.NUM_TAPS)) ||
            (offset >= L_CNT_BASE && offset < L_CNT_BASE + 9'(4 * NUM_COUNTERS))) begin
          return ACCESS_READ_ONLY;
        end
        return ACCESS_UNMAPPED;
      end
    endcase
  endfunction

  // Read value of every word. Unlisted words and bits read as zero.
  logic [GLOB_WORDS-1:0][31:0] glob_words;
  logic [NUM_PHYS-1:0][LANE_WORDS-1:0][31:0] lane_words;

  always_comb begin
    glob_words = '0;
    glob_words[G_ID[11:2]] = ID_VALUE;
    glob_words[G_BUILD[11:2]][3:0] = 4'(CFG.NUM_LANES);
    glob_words[G_BUILD[11:2]][15:8] = 8'(CFG.P);
    glob_words[G_BUILD[11:2]][20:16] = 5'(CFG.NUM_TAPS);
    glob_words[G_BUILD[11:2]][27:24] = 4'(CFG.NUM_PRE);
    glob_words[G_CTRL[11:2]] = glob_regs.ctrl;
    glob_words[G_MAP_SHADOW[11:2]] = glob_regs.map_shadow;
    glob_words[G_LANES_SHADOW[11:2]] = glob_regs.lanes_shadow;
    glob_words[G_MAP_ACTIVE[11:2]] = glob_stat.map_active;
    glob_words[G_LANES_ACTIVE[11:2]][3:0] = glob_stat.lanes_active;
    glob_words[G_LANES_ACTIVE[11:2]][8] = glob_stat.commit_pending;
    glob_words[G_LANES_ACTIVE[11:2]][18:16] = glob_stat.commit_result;
    glob_words[G_IRQ_STATUS[11:2]] = 32'(irq_status);
    glob_words[G_IRQ_ENABLE[11:2]] = glob_regs.irq_enable;
    glob_words[G_GROUP_STATUS[11:2]][0] = glob_stat.group_up;
    glob_words[G_GROUP_STATUS[11:2]][23:12] = glob_stat.read_phase;
    glob_words[G_GROUP_STATUS[11:2]][31:24] = glob_stat.expected_seq;
    glob_words[G_FREQ_STATUS[11:2]][STEP_W-1:0] = glob_stat.freq;
    glob_words[G_FREQ_CTRL[11:2]] = glob_regs.freq_ctrl;
    glob_words[G_MASTER_STATUS[11:2]][3:0] = glob_stat.master;
    glob_words[G_MASTER_STATUS[11:2]][4] = glob_stat.master_valid;
    glob_words[G_MASTER_STATUS[11:2]][5] = glob_stat.freq_valid;
    glob_words[G_REPAIR_STATUS[11:2]][0] = glob_stat.repair_outstanding;
    glob_words[G_REPAIR_STATUS[11:2]][1] = glob_stat.repair_pending;
    glob_words[G_REPAIR_STATUS[11:2]][6:4] = glob_stat.repair_req.logical;
    glob_words[G_REPAIR_STATUS[11:2]][11:8] = glob_stat.repair_req.failed_phys;
    glob_words[G_REPAIR_STATUS[11:2]][15:12] = glob_stat.repair_req.spare_phys;
    glob_words[G_REPAIR_TIMEOUT[11:2]] = glob_regs.repair_timeout;
    glob_words[G_HEALTH_MSE[11:2]] = glob_regs.health_mse;
    glob_words[G_HEALTH_CFG[11:2]] = glob_regs.health_cfg;
    glob_words[G_RSP_DROPPED[11:2]][CNT_W-1:0] = glob_stat.rsp_dropped;
    glob_words[G_EYE_CTRL[11:2]] = glob_regs.eye_ctrl;
    glob_words[G_EYE_WINDOW[11:2]] = glob_regs.eye_window;
    glob_words[G_EYE_STATUS[11:2]][0] = glob_stat.eye_busy;
    glob_words[G_EYE_STATUS[11:2]][1] = glob_stat.eye_done;
    glob_words[G_REPAIR_HOLDOFF[11:2]] = glob_regs.repair_holdoff;
    glob_words[G_ACQ_TIMEOUT[11:2]] = glob_regs.acq_timeout;
    glob_words[G_HEALTH_ENERGY[11:2]] = glob_regs.health_energy;
    glob_words[G_QUALITY_LIMIT[11:2]] = glob_regs.quality_limit;
    for (int i = 0; i < int'(EYE_BINS); i++) begin
      glob_words[int'(G_EYE_BIN[11:2])+i][EYE_CNT_W-1:0] = glob_stat.eye_bins[i];
    end
  end

  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_lane_words
    always_comb begin
      lane_words[p] = '0;
      lane_words[p][L_CTRL[8:2]] = lane_regs[p].ctrl;
      lane_words[p][L_STATUS[8:2]][0] = lane_stat[p].signal_detect;
      lane_words[p][L_STATUS[8:2]][1] = lane_stat[p].cdr_lock;
      lane_words[p][L_STATUS[8:2]][2] = lane_stat[p].marker_lock;
      lane_words[p][L_STATUS[8:2]][3] = lane_stat[p].aligned && lane_stat[p].marker_lock;
      lane_words[p][L_STATUS[8:2]][4] = lane_stat[p].failed;
      lane_words[p][L_STATUS[8:2]][5] = lane_stat[p].master;
      lane_words[p][L_STATUS[8:2]][6] = lane_stat[p].good;
      lane_words[p][L_STATUS[8:2]][7] = lane_stat[p].skew_error;
      lane_words[p][L_STATUS[8:2]][8] = lane_stat[p].reserved;
      lane_words[p][L_STATUS[8:2]][11:9] = lane_stat[p].train_state;
      lane_words[p][L_STATUS[8:2]][15:12] = lane_stat[p].marker_id;
      lane_words[p][L_STATUS[8:2]][16] = lane_stat[p].phase_alarm;
      lane_words[p][L_STATUS[8:2]][17] = lane_stat[p].quality_alarm;
      lane_words[p][L_STATUS[8:2]][18] = lane_stat[p].acq_failed;
      lane_words[p][L_STATUS[8:2]][19] = lane_stat[p].quality_timeout;
      lane_words[p][L_FE_OFFSET[8:2]] = lane_regs[p].fe_offset;
      lane_words[p][L_FE_TRIM[8:2]] = lane_regs[p].fe_trim;
      lane_words[p][L_AGC_CFG[8:2]] = lane_regs[p].agc_cfg;
      lane_words[p][L_AGC_GAIN[8:2]][GAIN_W-1:0] = lane_stat[p].agc_gain;
      lane_words[p][L_CDR_CFG[8:2]] = lane_regs[p].cdr_cfg;
      lane_words[p][L_CDR_STATUS[8:2]][PI_W-1:0] = lane_stat[p].pi_code;
      lane_words[p][L_CDR_STATUS[8:2]][31:8] = lane_stat[p].integrator;
      lane_words[p][L_BANK_CTRL[8:2]][0] = lane_regs[p].bank_ctrl[0];
      lane_words[p][L_BANK_CTRL[8:2]][8] = lane_stat[p].active_sel;
      lane_words[p][L_BANK_CTRL[8:2]][9] = lane_stat[p].swap_pending;
      lane_words[p][L_SHADOW_ALPHA[8:2]][ALPHA_W-1:0] = lane_stat[p].shadow.alpha;
      lane_words[p][L_SHADOW_LEVELS[8:2]] = lane_stat[p].shadow.levels;
      lane_words[p][L_ACTIVE_ALPHA[8:2]][ALPHA_W-1:0] = lane_stat[p].active.alpha;
      lane_words[p][L_ACTIVE_LEVELS[8:2]] = lane_stat[p].active.levels;
      lane_words[p][L_ADAPT_CFG[8:2]] = lane_regs[p].adapt_cfg;
      lane_words[p][L_MSE[8:2]][MSE_W-1:0] = lane_stat[p].mse;
      lane_words[p][L_DESKEW[8:2]][7:0] = lane_stat[p].deskew_delay;
      lane_words[p][L_HUNT[8:2]][3:0] = lane_stat[p].hunt_id;
      lane_words[p][L_HUNT[8:2]][4] = lane_stat[p].hunt_id_valid;
      for (int i = 0; i < int'(CFG.NUM_TAPS); i++) begin
        lane_words[p][int'(L_SHADOW_TAP[8:2])+i][TAP_W-1:0] = lane_stat[p].shadow.taps[i];
        lane_words[p][int'(L_ACTIVE_TAP[8:2])+i][TAP_W-1:0] = lane_stat[p].active.taps[i];
      end
      for (int c = 0; c < int'(NUM_COUNTERS); c++) begin
        lane_words[p][int'(L_CNT_BASE[8:2])+c][CNT_W-1:0] = counters[p][c];
      end
    end
  end

  // Request decode
  typedef struct packed {
    logic ctrl;
    logic map_shadow;
    logic lanes_shadow;
    logic commit;
    logic irq_status;
    logic irq_enable;
    logic freq_ctrl;
    logic repair_timeout;
    logic health_mse;
    logic health_cfg;
    logic repair_release;
    logic eye_ctrl;
    logic eye_window;
    logic repair_holdoff;
    logic acq_timeout;
    logic health_energy;
    logic quality_limit;
  } glob_write_t;

  typedef struct packed {
    logic ctrl;
    logic fe_offset;
    logic fe_trim;
    logic agc_cfg;
    logic cdr_cfg;
    logic bank_ctrl;
    logic shadow_alpha;
    logic shadow_levels;
    logic adapt_cfg;
    logic cnt_ctrl;
    logic shadow_tap;
  } lane_write_t;

  typedef struct packed {
    logic [GLOB_WORDS-1:0] glob_read;
    logic [LANE_WORDS-1:0] lane_read;
    logic [NUM_PHYS-1:0]   lane;
    glob_write_t           glob_write;
    lane_write_t           lane_write;
    logic [3:0]            tap_index;
    logic                  error;
  } decode_t;

  function automatic decode_t decode(logic [APB_ADDR_W-1:0] address, logic write_request);
    decode_t result;
    logic [11:0] glob_offset;
    logic [8:0] lane_offset;
    logic glob_space;
    logic lane_exists;
    access_e kind;
    logic read;
    logic write;

    glob_offset = {address[11:2], 2'b00};
    lane_offset = {address[LANE_PAGE_W-1:2], 2'b00};
    glob_space = address < LANE_BASE;
    result = '0;
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      result.lane[p] = address[APB_ADDR_W-1:LANE_PAGE_W] ==
          (APB_ADDR_W - LANE_PAGE_W)'((int'(LANE_BASE) >> LANE_PAGE_W) + p);
    end
    lane_exists = |result.lane;

    if (glob_space) begin
      kind = glob_kind(glob_offset);
    end else if (lane_exists) begin
      kind = lane_kind(lane_offset);
    end else begin
      kind = ACCESS_UNMAPPED;
    end
    result.error = (kind == ACCESS_UNMAPPED) || (write_request && kind == ACCESS_READ_ONLY);

    // The selects leave the kind out, so that its decode stays off their path. An unmapped
    // word reads as zero anyway, every word given a write select is writable, and the lane
    // select of the page qualifies both.
    read = !write_request;
    write = write_request;

    // Reads
    for (int w = 0; w < int'(GLOB_WORDS); w++) begin
      result.glob_read[w] = read && glob_space && address[11:2] == 10'(w);
    end
    for (int w = 0; w < int'(LANE_WORDS); w++) begin
      result.lane_read[w] = read && address[LANE_PAGE_W-1:2] == 7'(w);
    end

    // Writes
    result.glob_write.ctrl = write && glob_space && glob_offset == G_CTRL;
    result.glob_write.map_shadow = write && glob_space && glob_offset == G_MAP_SHADOW;
    result.glob_write.lanes_shadow = write && glob_space && glob_offset == G_LANES_SHADOW;
    result.glob_write.commit = write && glob_space && glob_offset == G_COMMIT;
    result.glob_write.irq_status = write && glob_space && glob_offset == G_IRQ_STATUS;
    result.glob_write.irq_enable = write && glob_space && glob_offset == G_IRQ_ENABLE;
    result.glob_write.freq_ctrl = write && glob_space && glob_offset == G_FREQ_CTRL;
    result.glob_write.repair_timeout = write && glob_space && glob_offset == G_REPAIR_TIMEOUT;
    result.glob_write.health_mse = write && glob_space && glob_offset == G_HEALTH_MSE;
    result.glob_write.health_cfg = write && glob_space && glob_offset == G_HEALTH_CFG;
    result.glob_write.repair_release = write && glob_space && glob_offset == G_REPAIR_RELEASE;
    result.glob_write.eye_ctrl = write && glob_space && glob_offset == G_EYE_CTRL;
    result.glob_write.eye_window = write && glob_space && glob_offset == G_EYE_WINDOW;
    result.glob_write.repair_holdoff = write && glob_space && glob_offset == G_REPAIR_HOLDOFF;
    result.glob_write.acq_timeout = write && glob_space && glob_offset == G_ACQ_TIMEOUT;
    result.glob_write.health_energy = write && glob_space && glob_offset == G_HEALTH_ENERGY;
    result.glob_write.quality_limit = write && glob_space && glob_offset == G_QUALITY_LIMIT;

    result.lane_write.ctrl = write && lane_offset == L_CTRL;
    result.lane_write.fe_offset = write && lane_offset == L_FE_OFFSET;
    result.lane_write.fe_trim = write && lane_offset == L_FE_TRIM;
    result.lane_write.agc_cfg = write && lane_offset == L_AGC_CFG;
    result.lane_write.cdr_cfg = write && lane_offset == L_CDR_CFG;
    result.lane_write.bank_ctrl = write && lane_offset == L_BANK_CTRL;
    result.lane_write.shadow_alpha = write && lane_offset == L_SHADOW_ALPHA;
    result.lane_write.shadow_levels = write && lane_offset == L_SHADOW_LEVELS;
    result.lane_write.adapt_cfg = write && lane_offset == L_ADAPT_CFG;
    result.lane_write.cnt_ctrl = write && lane_offset == L_CNT_CTRL;
    result.lane_write.shadow_tap = write && lane_offset >= L_SHADOW_TAP &&
        lane_offset < L_SHADOW_TAP + 9'(4 * CFG.NUM_TAPS);
    result.tap_index = lane_offset[5:2];
    return result;
  endfunction

  // Request capture. The request and its decode are registered in the setup
  // phase, so the access cycle starts from one-hot word and lane selects in
  // flops and only gates the selected words onto the read data. Until a
  // transfer is captured they load in every cycle, which keeps psel off
  // their enable, and nothing reads them before the access. A transfer whose
  // setup phase fell in reset is captured in its first access cycle and
  // takes one more wait state.
  // PPROT is accepted and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  apb_req_t req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  decode_t decode_q;
  logic captured;
  logic access;
  logic pready_q;
  logic [31:0] prdata_q;
  logic pslverr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      decode_q <= '0;
      captured <= 1'b0;
    end else if (pready_q) begin
      captured <= 1'b0;
    end else if (!captured) begin
      req_q <= apb_req;
      decode_q <= decode(apb_req.paddr, apb_req.pwrite);
      captured <= apb_req.psel;
    end
  end

  assign access = apb_req.psel && apb_req.penable && captured && !pready_q;

  // Read data, the OR of the selected words
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    for (int w = 0; w < int'(GLOB_WORDS); w++) begin
      if (decode_q.glob_read[w]) begin
        read_data |= glob_words[w];
      end
    end
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      for (int w = 0; w < int'(LANE_WORDS); w++) begin
        if (decode_q.lane[p] && decode_q.lane_read[w]) begin
          read_data |= lane_words[p][w];
        end
      end
    end
  end

  // Response of this access. Writes and errors select no word, so they read zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= access;
      prdata_q  <= access ? read_data : '0;
      pslverr_q <= access && decode_q.error;
    end
  end

  always_comb begin
    apb_rsp = '0;
    apb_rsp.pready = pready_q;
    apb_rsp.prdata = prdata_q;
    apb_rsp.pslverr = pslverr_q;
  end

  // Register writes
  glob_write_t glob_write;
  logic [NUM_PHYS-1:0] lane_access;
  lane_write_t [NUM_PHYS-1:0] lane_write;

  assign glob_write = access ? decode_q.glob_write : '0;

  always_comb begin
    for (int p = 0; p < int'(NUM_PHYS); p++) begin
      lane_access[p] = access && decode_q.lane[p];
      lane_write[p]  = lane_access[p] ? decode_q.lane_write : '0;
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
      glob_regs.health_energy <= HEALTH_ENERGY_RESET;
      glob_regs.quality_limit <= QUALITY_LIMIT_RESET;
    end else begin
      glob_regs.eye_ctrl[0] <= 1'b0;
      if (glob_write.ctrl) begin
        glob_regs.ctrl <= merge_strobes(glob_regs.ctrl, req_q.pwdata, req_q.pstrb) & 32'h7;
      end
      if (glob_write.map_shadow) begin
        glob_regs.map_shadow <= merge_strobes(glob_regs.map_shadow, req_q.pwdata, req_q.pstrb);
      end
      if (glob_write.lanes_shadow) begin
        glob_regs.lanes_shadow <= merge_strobes(glob_regs.lanes_shadow, req_q.pwdata, req_q.pstrb) &
            32'hF;
      end
      if (glob_write.irq_enable) begin
        glob_regs.irq_enable <= merge_strobes(glob_regs.irq_enable, req_q.pwdata, req_q.pstrb) &
            32'((1 << NUM_IRQ) - 1);
      end
      if (glob_write.freq_ctrl) begin
        glob_regs.freq_ctrl <= merge_strobes(glob_regs.freq_ctrl, req_q.pwdata, req_q.pstrb) &
            32'h0F0F;
      end
      if (glob_write.repair_timeout) begin
        glob_regs.repair_timeout <=
            merge_strobes(glob_regs.repair_timeout, req_q.pwdata, req_q.pstrb) & 32'hFFFF;
      end
      if (glob_write.health_mse) begin
        glob_regs.health_mse <= merge_strobes(glob_regs.health_mse, req_q.pwdata, req_q.pstrb) &
            32'hFFFF;
      end
      if (glob_write.health_cfg) begin
        glob_regs.health_cfg <= merge_strobes(glob_regs.health_cfg, req_q.pwdata, req_q.pstrb) &
            32'hFF0F_0F0F;
      end
      if (glob_write.eye_ctrl) begin
        glob_regs.eye_ctrl <= merge_strobes(glob_regs.eye_ctrl, req_q.pwdata, req_q.pstrb) & 32'hF1;
      end
      if (glob_write.eye_window) begin
        glob_regs.eye_window <= merge_strobes(glob_regs.eye_window, req_q.pwdata, req_q.pstrb) &
            32'hFFFF;
      end
      if (glob_write.repair_holdoff) begin
        glob_regs.repair_holdoff <=
            merge_strobes(glob_regs.repair_holdoff, req_q.pwdata, req_q.pstrb) & 32'hFFFF;
      end
      if (glob_write.acq_timeout) begin
        glob_regs.acq_timeout <= merge_strobes(glob_regs.acq_timeout, req_q.pwdata, req_q.pstrb) &
            32'hFFFF;
      end
      if (glob_write.health_energy) begin
        glob_regs.health_energy <=
            merge_strobes(glob_regs.health_energy, req_q.pwdata, req_q.pstrb) & 32'hFFFF;
      end
      if (glob_write.quality_limit) begin
        glob_regs.quality_limit <=
            merge_strobes(glob_regs.quality_limit, req_q.pwdata, req_q.pstrb) & 32'hFFFF;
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
      commit_pulse  <= glob_write.commit && req_q.pstrb[0] && req_q.pwdata[0];
      release_pulse <= glob_write.repair_release && req_q.pstrb[0] && req_q.pwdata[0];
    end
  end
  // Lane registers
  ajr_bank_wr_t [NUM_PHYS-1:0] bank_wr;
  logic [NUM_PHYS-1:0] bank_commit;
  logic [NUM_PHYS-1:0] cnt_clear;

  for (genvar p = 0; p < NUM_PHYS; p++) begin : g_lane_regs
    // Bank write of this access, formed from the captured request and gated last
    ajr_bank_wr_t bank_wr_next;

    always_comb begin
      bank_wr_next = '0;
      if (decode_q.lane_write.shadow_alpha) begin
        bank_wr_next.valid = req_q.pstrb[0];
        bank_wr_next.kind = BANK_WR_ALPHA;
        bank_wr_next.data =
            merge_strobes(32'(lane_stat[p].shadow.alpha), req_q.pwdata, req_q.pstrb);
      end
      if (decode_q.lane_write.shadow_levels) begin
        bank_wr_next.valid = |req_q.pstrb;
        bank_wr_next.kind  = BANK_WR_LEVELS;
        bank_wr_next.data  = merge_strobes(lane_stat[p].shadow.levels, req_q.pwdata, req_q.pstrb);
      end
      if (decode_q.lane_write.shadow_tap) begin
        bank_wr_next.valid = req_q.pstrb[0];
        bank_wr_next.kind  = BANK_WR_TAP;
        bank_wr_next.index = decode_q.tap_index;
        bank_wr_next.data  = 32'(req_q.pwdata[TAP_W-1:0]);
      end
    end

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
        bank_wr[p] <= lane_access[p] ? bank_wr_next : '0;
        bank_commit[p] <= lane_access[p] && decode_q.lane_write.bank_ctrl && req_q.pstrb[0] &&
            req_q.pwdata[1];
        cnt_clear[p] <= lane_access[p] && decode_q.lane_write.cnt_ctrl && req_q.pstrb[0] &&
            req_q.pwdata[0];
        if (lane_write[p].ctrl) begin
          lane_regs[p].ctrl <= merge_strobes(lane_regs[p].ctrl, req_q.pwdata, req_q.pstrb) & 32'h3F;
        end
        if (lane_write[p].fe_offset) begin
          lane_regs[p].fe_offset <=
              merge_strobes(lane_regs[p].fe_offset, req_q.pwdata, req_q.pstrb) & 32'hFF;
        end
        if (lane_write[p].fe_trim) begin
          lane_regs[p].fe_trim <= merge_strobes(lane_regs[p].fe_trim, req_q.pwdata, req_q.pstrb) &
              32'hFF;
        end
        if (lane_write[p].agc_cfg) begin
          lane_regs[p].agc_cfg <= merge_strobes(lane_regs[p].agc_cfg, req_q.pwdata, req_q.pstrb) &
              32'h0FFF;
        end
        if (lane_write[p].cdr_cfg) begin
          lane_regs[p].cdr_cfg <= merge_strobes(lane_regs[p].cdr_cfg, req_q.pwdata, req_q.pstrb) &
              32'h00FF_0F0F;
        end
        if (lane_write[p].bank_ctrl) begin
          lane_regs[p].bank_ctrl <=
              merge_strobes(lane_regs[p].bank_ctrl, req_q.pwdata, req_q.pstrb) & 32'h1;
        end
        if (lane_write[p].adapt_cfg) begin
          lane_regs[p].adapt_cfg <=
              merge_strobes(lane_regs[p].adapt_cfg, req_q.pwdata, req_q.pstrb) & 32'hFFFF_000F;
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
    glob_cfg.energy_limit = glob_regs.health_energy[7:0];
    glob_cfg.excursion_limit = glob_regs.health_energy[15:8];
    glob_cfg.quality_limit = glob_regs.quality_limit[15:0];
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
  assign irq_clear = glob_write.irq_status ? irq_clear_word[NUM_IRQ-1:0] : '0;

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
