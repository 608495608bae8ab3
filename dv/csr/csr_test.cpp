// Register block test against the C register header
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "Vtb_csr_dut.h"
#include "ajr_regs.h"
#include "verilated.h"

namespace {

constexpr unsigned kNumLanes = 8;
constexpr unsigned kNumPhys = kNumLanes + 1;
constexpr unsigned kP = 160;
constexpr unsigned kNumTaps = 12;
constexpr unsigned kNumPre = 3;
constexpr uint64_t kWatchdogCycles = 2000000;

struct Harness {
  Vtb_csr_dut dut;
  uint64_t cycle = 0;
  unsigned failures = 0;

  void tick() {
    dut.clk = 0;
    dut.eval();
    dut.clk = 1;
    dut.eval();
    cycle++;
    if (cycle > kWatchdogCycles) {
      std::printf("watchdog expired at cycle %llu\n", (unsigned long long)cycle);
      std::printf("TEST FAILED\n");
      std::exit(1);
    }
  }

  void check(bool condition, const char* what, uint32_t seen, uint32_t expected) {
    if (!condition) {
      failures++;
      if (failures < 40) {
        std::printf("MISMATCH %s: seen 0x%08x expected 0x%08x\n", what, seen, expected);
      }
    }
  }

  void reset() {
    dut.rst_n = 0;
    dut.psel = 0;
    dut.penable = 0;
    dut.irq_event = 0;
    dut.lane_event_flat = 0;
    for (int i = 0; i < 4; i++) tick();
    dut.rst_n = 1;
  }

  // One APB transfer, returns the cycles spent in the access phase
  unsigned transfer(bool write, uint32_t address, uint32_t data, unsigned strobes, uint32_t* rdata,
                    bool* error) {
    dut.psel = 1;
    dut.penable = 0;
    dut.pwrite = write;
    dut.paddr = address;
    dut.pwdata = data;
    dut.pstrb = write ? strobes : 0;
    tick();
    dut.penable = 1;
    unsigned waits = 0;
    for (;;) {
      dut.eval();
      if (dut.pready) break;
      tick();
      waits++;
    }
    *rdata = dut.prdata;
    *error = dut.pslverr;
    tick();
    dut.psel = 0;
    dut.penable = 0;
    check(waits == 1, "wait states", waits, 1);
    return waits;
  }

  uint32_t read(uint32_t address, bool expect_error = false) {
    uint32_t value;
    bool error;
    transfer(false, address, 0, 0, &value, &error);
    check(error == expect_error, "read error flag", address, expect_error);
    return value;
  }

  void write(uint32_t address, uint32_t data, unsigned strobes = 0xF, bool expect_error = false) {
    uint32_t value;
    bool error;
    transfer(true, address, data, strobes, &value, &error);
    check(error == expect_error, "write error flag", address, expect_error);
  }

  void expect_read(uint32_t address, uint32_t expected, const char* name) {
    uint32_t value = read(address);
    if (value != expected) {
      failures++;
      std::printf("MISMATCH %s at 0x%04x: seen 0x%08x expected 0x%08x\n", name, address, value,
                  expected);
    }
  }
};

uint32_t sign_extend_22(int32_t value) { return static_cast<uint32_t>(value) & 0x3FFFFFu; }

void test_reset_values(Harness& h) {
  h.expect_read(AJR_ID, AJR_ID_VALUE, "ID");
  uint32_t build = h.read(AJR_BUILD);
  h.check(AJR_BUILD_NUM_LANES(build) == kNumLanes, "BUILD lanes", build, kNumLanes);
  h.check(AJR_BUILD_P(build) == kP, "BUILD P", build, kP);
  h.check(AJR_BUILD_NUM_TAPS(build) == kNumTaps, "BUILD taps", build, kNumTaps);
  h.check(AJR_BUILD_NUM_PRE(build) == kNumPre, "BUILD pre", build, kNumPre);
  h.expect_read(AJR_CTRL, AJR_CTRL_RESET, "CTRL");
  h.expect_read(AJR_MAP_SHADOW, AJR_MAP_SHADOW_RESET_8, "MAP_SHADOW");
  h.expect_read(AJR_LANES_SHADOW, kNumLanes, "LANES_SHADOW");
  h.expect_read(AJR_COMMIT, 0, "COMMIT");
  h.expect_read(AJR_IRQ_STATUS, 0, "IRQ_STATUS");
  h.expect_read(AJR_IRQ_ENABLE, 0, "IRQ_ENABLE");
  h.expect_read(AJR_FREQ_CTRL, AJR_FREQ_CTRL_RESET, "FREQ_CTRL");
  h.expect_read(AJR_REPAIR_TIMEOUT, AJR_REPAIR_TIMEOUT_RESET, "REPAIR_TIMEOUT");
  h.expect_read(AJR_HEALTH_MSE, AJR_HEALTH_MSE_RESET, "HEALTH_MSE");
  h.expect_read(AJR_HEALTH_CFG, AJR_HEALTH_CFG_RESET, "HEALTH_CFG");
  h.expect_read(AJR_EYE_CTRL, 0, "EYE_CTRL");
  h.expect_read(AJR_REPAIR_RELEASE, 0, "REPAIR_RELEASE");
  h.expect_read(AJR_EYE_WINDOW, AJR_EYE_WINDOW_RESET, "EYE_WINDOW");
  h.expect_read(AJR_REPAIR_HOLDOFF, AJR_REPAIR_HOLDOFF_RESET, "REPAIR_HOLDOFF");
  h.expect_read(AJR_ACQ_TIMEOUT, AJR_ACQ_TIMEOUT_RESET, "ACQ_TIMEOUT");
  h.expect_read(AJR_HEALTH_ENERGY, AJR_HEALTH_ENERGY_RESET, "HEALTH_ENERGY");
  h.expect_read(AJR_QUALITY_LIMIT, AJR_QUALITY_LIMIT_RESET, "QUALITY_LIMIT");
  h.check(h.dut.closed_thresh == AJR_HEALTH_CFG_CLOSED_THRESH(AJR_HEALTH_CFG_RESET),
          "closed_thresh out", h.dut.closed_thresh, AJR_HEALTH_CFG_CLOSED_THRESH(AJR_HEALTH_CFG_RESET));
  h.check(h.dut.repair_holdoff == AJR_REPAIR_HOLDOFF_RESET, "repair_holdoff out",
          h.dut.repair_holdoff, AJR_REPAIR_HOLDOFF_RESET);
  h.check(h.dut.acq_timeout == AJR_ACQ_TIMEOUT_RESET, "acq_timeout out", h.dut.acq_timeout,
          AJR_ACQ_TIMEOUT_RESET);
  h.check(h.dut.energy_limit == AJR_HEALTH_ENERGY_LIMIT(AJR_HEALTH_ENERGY_RESET), "energy_limit out",
          h.dut.energy_limit, AJR_HEALTH_ENERGY_LIMIT(AJR_HEALTH_ENERGY_RESET));
  h.check(h.dut.excursion_limit == AJR_HEALTH_ENERGY_EXCURSION_LIMIT(AJR_HEALTH_ENERGY_RESET),
          "excursion_limit out", h.dut.excursion_limit,
          AJR_HEALTH_ENERGY_EXCURSION_LIMIT(AJR_HEALTH_ENERGY_RESET));
  h.check(h.dut.quality_limit == AJR_QUALITY_LIMIT_BEATS(AJR_QUALITY_LIMIT_RESET),
          "quality_limit out", h.dut.quality_limit, AJR_QUALITY_LIMIT_BEATS(AJR_QUALITY_LIMIT_RESET));
  for (unsigned lane = 0; lane < kNumPhys; lane++) {
    h.expect_read(AJR_LANE_REG(lane, AJR_LANE_CTRL), AJR_LANE_CTRL_RESET, "LANE_CTRL");
    h.expect_read(AJR_LANE_REG(lane, AJR_FE_OFFSET), 0, "FE_OFFSET");
    h.expect_read(AJR_LANE_REG(lane, AJR_FE_TRIM), AJR_FE_TRIM_RESET, "FE_TRIM");
    h.expect_read(AJR_LANE_REG(lane, AJR_AGC_CFG), AJR_AGC_CFG_RESET, "AGC_CFG");
    h.expect_read(AJR_LANE_REG(lane, AJR_CDR_CFG), AJR_CDR_CFG_RESET, "CDR_CFG");
    h.expect_read(AJR_LANE_REG(lane, AJR_ADAPT_CFG), AJR_ADAPT_CFG_RESET, "ADAPT_CFG");
    h.expect_read(AJR_LANE_REG(lane, AJR_BANK_CTRL), 0, "BANK_CTRL");
    h.expect_read(AJR_LANE_REG(lane, AJR_CNT_CTRL), 0, "CNT_CTRL");
    for (unsigned c = 0; c < 6; c++) {
      h.expect_read(AJR_LANE_REG(lane, AJR_CNT_BAD_MARKER + 4 * c), 0, "counter");
    }
  }
}

// Status registers show the pattern that the DUT wrapper drives
void test_status_fields(Harness& h) {
  h.expect_read(AJR_MAP_ACTIVE, 0x87654321u, "MAP_ACTIVE");
  h.expect_read(AJR_LANES_ACTIVE, 5u | (AJR_RESULT_DUP_ID << 16), "LANES_ACTIVE");
  h.expect_read(AJR_GROUP_STATUS, AJR_GROUP_UP | (0xABCu << 12) | (0x5Au << 24), "GROUP_STATUS");
  h.expect_read(AJR_FREQ_STATUS, sign_extend_22(-3), "FREQ_STATUS");
  h.expect_read(AJR_MASTER_STATUS, 6u | AJR_MASTER_VALID, "MASTER_STATUS");
  h.expect_read(AJR_REPAIR_STATUS, AJR_REPAIR_OUTSTANDING | (2u << 4) | (2u << 8) | (8u << 12),
                "REPAIR_STATUS");
  h.expect_read(AJR_EYE_STATUS, AJR_EYE_DONE, "EYE_STATUS");
  h.expect_read(AJR_RSP_DROPPED, 0x0123, "RSP_DROPPED");
  for (unsigned i = 0; i < AJR_EYE_BINS; i++) {
    h.expect_read(AJR_EYE_BIN(i), i * 3 + 1, "EYE_BIN");
  }
  for (unsigned lane = 0; lane < kNumPhys; lane++) {
    // The pattern sets marker lock on odd lanes and aligned on lanes 2, 3, 6
    // and 7, and aligned reads 1 only together with marker lock
    uint32_t status = AJR_LANE_STATUS_CDR_LOCK | (lane << 12);
    if (lane & 1) status |= AJR_LANE_STATUS_MARKER_LOCK | AJR_LANE_STATUS_ACQ_TIMEOUT;
    if ((lane & 3) == 3) status |= AJR_LANE_STATUS_ALIGNED;
    if (lane & 2) status |= AJR_LANE_STATUS_QUALITY_ALARM;
    if (lane & 4) status |= AJR_LANE_STATUS_PHASE_ALARM;
    if ((lane ^ (lane >> 1)) & 1) status |= AJR_LANE_STATUS_QUALITY_TIMEOUT;
    h.expect_read(AJR_LANE_REG(lane, AJR_LANE_STATUS), status, "LANE_STATUS");
    h.expect_read(AJR_LANE_REG(lane, AJR_AGC_GAIN), lane * 37 + 5, "AGC_GAIN");
    h.expect_read(AJR_LANE_REG(lane, AJR_CDR_STATUS), (lane + 1) | ((lane * 1000u) << 8),
                  "CDR_STATUS");
    h.expect_read(AJR_LANE_REG(lane, AJR_MSE), 0x1000u + lane, "MSE");
    h.expect_read(AJR_LANE_REG(lane, AJR_DESKEW), lane * 3, "DESKEW");
    h.expect_read(AJR_LANE_REG(lane, AJR_SHADOW_ALPHA), lane + 100, "SHADOW_ALPHA");
    h.expect_read(AJR_LANE_REG(lane, AJR_SHADOW_LEVELS), AJR_LEVELS_RESET + lane, "SHADOW_LEVELS");
    h.expect_read(AJR_LANE_REG(lane, AJR_ACTIVE_ALPHA), lane + 200, "ACTIVE_ALPHA");
    for (unsigned t = 0; t < kNumTaps; t++) {
      h.expect_read(AJR_LANE_REG(lane, AJR_SHADOW_TAP(t)), (lane * 16 + t) & 0xFF, "SHADOW_TAP");
      h.expect_read(AJR_LANE_REG(lane, AJR_ACTIVE_TAP(t)), (lane * 16 + t + 1) & 0xFF,
                    "ACTIVE_TAP");
    }
  }
}

void test_errors(Harness& h) {
  const uint32_t unmapped[] = {0x06C, 0x0FC, 0x200, 0x0FFC,
                               AJR_LANE_REG(kNumPhys, 0), AJR_LANE_REG(kNumPhys + 3, 0x10),
                               0xFFFC, AJR_LANE_REG(0, 0x020), AJR_LANE_REG(0, 0x03C),
                               AJR_LANE_REG(0, AJR_SHADOW_TAP(kNumTaps)),
                               AJR_LANE_REG(1, AJR_ACTIVE_TAP(kNumTaps)), AJR_LANE_REG(2, 0x0DC),
                               AJR_LANE_REG(3, 0x0EC), AJR_LANE_REG(4, 0x1FC)};
  for (uint32_t address : unmapped) {
    uint32_t value = h.read(address, true);
    h.check(value == 0, "unmapped read data", value, 0);
    h.write(address, 0xFFFFFFFFu, 0xF, true);
  }

  // Read-only registers refuse writes and keep their value
  const uint32_t read_only[] = {AJR_ID,
                                AJR_BUILD,
                                AJR_MAP_ACTIVE,
                                AJR_LANES_ACTIVE,
                                AJR_GROUP_STATUS,
                                AJR_FREQ_STATUS,
                                AJR_MASTER_STATUS,
                                AJR_REPAIR_STATUS,
                                AJR_EYE_STATUS,
                                AJR_RSP_DROPPED,
                                AJR_EYE_BIN(5),
                                AJR_LANE_REG(0, AJR_LANE_STATUS),
                                AJR_LANE_REG(1, AJR_AGC_GAIN),
                                AJR_LANE_REG(2, AJR_CDR_STATUS),
                                AJR_LANE_REG(3, AJR_ACTIVE_ALPHA),
                                AJR_LANE_REG(4, AJR_ACTIVE_LEVELS),
                                AJR_LANE_REG(5, AJR_ACTIVE_TAP(2)),
                                AJR_LANE_REG(6, AJR_CNT_ERASED),
                                AJR_LANE_REG(7, AJR_MSE),
                                AJR_LANE_REG(8, AJR_DESKEW),
                                AJR_LANE_REG(8, AJR_HUNT)};
  for (uint32_t address : read_only) {
    uint32_t before = h.read(address);
    h.write(address, ~before, 0xF, true);
    uint32_t after = h.read(address);
    h.check(after == before, "read-only value kept", after, before);
  }
  h.expect_read(AJR_ID, AJR_ID_VALUE, "ID after writes");
}

void test_read_write(Harness& h, std::mt19937& rng) {
  struct Rw {
    uint32_t address;
    uint32_t mask;
  };
  std::vector<Rw> registers = {{AJR_CTRL, 0x7},           {AJR_MAP_SHADOW, 0xFFFFFFFFu},
                               {AJR_LANES_SHADOW, 0xF},   {AJR_IRQ_ENABLE, AJR_IRQ_ALL},
                               {AJR_FREQ_CTRL, 0x0F0F},   {AJR_REPAIR_TIMEOUT, 0xFFFF},
                               {AJR_HEALTH_MSE, 0xFFFF},  {AJR_HEALTH_CFG, 0xFF0F0F0Fu},
                               {AJR_EYE_WINDOW, 0xFFFF},  {AJR_REPAIR_HOLDOFF, 0xFFFF},
                               {AJR_ACQ_TIMEOUT, 0xFFFF},
                               {AJR_HEALTH_ENERGY, 0xFFFF}, {AJR_QUALITY_LIMIT, 0xFFFF}};
  for (unsigned lane = 0; lane < kNumPhys; lane++) {
    registers.push_back({AJR_LANE_REG(lane, AJR_FE_OFFSET), 0xFF});
    registers.push_back({AJR_LANE_REG(lane, AJR_FE_TRIM), 0xFF});
    registers.push_back({AJR_LANE_REG(lane, AJR_AGC_CFG), 0x0FFF});
    registers.push_back({AJR_LANE_REG(lane, AJR_CDR_CFG), 0x00FF0F0F});
    registers.push_back({AJR_LANE_REG(lane, AJR_ADAPT_CFG), 0xFFFF000Fu});
  }
  std::vector<uint32_t> shadow(registers.size());
  for (size_t i = 0; i < registers.size(); i++) shadow[i] = h.read(registers[i].address);
  for (int round = 0; round < 400; round++) {
    size_t i = rng() % registers.size();
    uint32_t data = rng();
    unsigned strobes = rng() & 0xF;
    h.write(registers[i].address, data, strobes);
    for (int b = 0; b < 4; b++) {
      if (strobes & (1u << b)) {
        shadow[i] = (shadow[i] & ~(0xFFu << (8 * b))) | (data & (0xFFu << (8 * b)));
      }
    }
    shadow[i] &= registers[i].mask;
    h.expect_read(registers[i].address, shadow[i], "read back");
  }

  // The new global fields reach the configuration
  h.write(AJR_HEALTH_CFG, 0x5A040408u);
  h.write(AJR_REPAIR_HOLDOFF, 0x1234);
  h.write(AJR_ACQ_TIMEOUT, 0xBEEF);
  h.write(AJR_HEALTH_ENERGY, 0xA53C);
  h.write(AJR_QUALITY_LIMIT, 0xFFFF1357u);
  h.check(h.dut.closed_thresh == 0x5A, "closed_thresh out", h.dut.closed_thresh, 0x5A);
  h.check(h.dut.repair_holdoff == 0x1234, "repair_holdoff out", h.dut.repair_holdoff, 0x1234);
  h.check(h.dut.acq_timeout == 0xBEEF, "acq_timeout out", h.dut.acq_timeout, 0xBEEF);
  h.check(h.dut.energy_limit == 0x3C, "energy_limit out", h.dut.energy_limit, 0x3C);
  h.check(h.dut.excursion_limit == 0xA5, "excursion_limit out", h.dut.excursion_limit, 0xA5);
  h.check(h.dut.quality_limit == 0x1357, "quality_limit out", h.dut.quality_limit, 0x1357);
}

void test_irq(Harness& h) {
  h.write(AJR_IRQ_STATUS, AJR_IRQ_ALL);
  h.write(AJR_IRQ_ENABLE, 0);
  h.dut.irq_event = AJR_IRQ_COMMIT_ERR | AJR_IRQ_SKEW_ERR;
  h.tick();
  h.dut.irq_event = 0;
  h.tick();
  h.expect_read(AJR_IRQ_STATUS, AJR_IRQ_COMMIT_ERR | AJR_IRQ_SKEW_ERR, "IRQ_STATUS set");
  h.check(h.dut.irq == 0, "irq masked", h.dut.irq, 0);
  h.write(AJR_IRQ_ENABLE, AJR_IRQ_SKEW_ERR);
  h.tick();
  h.check(h.dut.irq == 1, "irq enabled", h.dut.irq, 1);
  h.write(AJR_IRQ_STATUS, AJR_IRQ_SKEW_ERR);
  h.tick();
  h.check(h.dut.irq == 0, "irq after W1C", h.dut.irq, 0);
  h.expect_read(AJR_IRQ_STATUS, AJR_IRQ_COMMIT_ERR, "IRQ_STATUS after W1C");

  // An event in the cycle of its own clear leaves the bit set
  h.dut.psel = 1;
  h.dut.penable = 0;
  h.dut.pwrite = 1;
  h.dut.paddr = AJR_IRQ_STATUS;
  h.dut.pwdata = AJR_IRQ_ALL;
  h.dut.pstrb = 0xF;
  h.tick();
  h.dut.penable = 1;
  h.dut.irq_event = AJR_IRQ_REPAIR_DONE;
  h.tick();
  h.dut.irq_event = 0;
  h.check(h.dut.pready == 1, "pready", h.dut.pready, 1);
  h.tick();
  h.dut.psel = 0;
  h.dut.penable = 0;
  h.expect_read(AJR_IRQ_STATUS, AJR_IRQ_REPAIR_DONE, "event wins over clear");
  h.write(AJR_IRQ_STATUS, AJR_IRQ_ALL);
  h.write(AJR_IRQ_ENABLE, 0);
}

void test_counters(Harness& h) {
  for (unsigned lane = 0; lane < kNumPhys; lane++) {
    h.write(AJR_LANE_REG(lane, AJR_CNT_CTRL), AJR_CNT_CTRL_CLEAR);
  }
  // Counter c of lane p counts event bit (5 - c) of that lane
  std::vector<uint32_t> expected(kNumPhys * 6, 0);
  std::mt19937 rng(7);
  for (int cycle = 0; cycle < 3000; cycle++) {
    uint64_t events = 0;
    for (unsigned bit = 0; bit < kNumPhys * 6; bit++) {
      if ((rng() % 5) == 0) events |= 1ull << bit;
    }
    h.dut.lane_event_flat = events;
    h.tick();
    for (unsigned lane = 0; lane < kNumPhys; lane++) {
      for (unsigned c = 0; c < 6; c++) {
        if (events & (1ull << (lane * 6 + 5 - c))) expected[lane * 6 + c]++;
      }
    }
  }
  h.dut.lane_event_flat = 0;
  for (unsigned lane = 0; lane < kNumPhys; lane++) {
    for (unsigned c = 0; c < 6; c++) {
      h.expect_read(AJR_LANE_REG(lane, AJR_CNT_BAD_MARKER + 4 * c), expected[lane * 6 + c],
                    "counter value");
    }
  }

  // Saturation
  h.dut.lane_event_flat = 1ull << 5;
  for (int cycle = 0; cycle < 70000; cycle++) h.tick();
  h.dut.lane_event_flat = 0;
  h.expect_read(AJR_LANE_REG(0, AJR_CNT_BAD_MARKER), 0xFFFF, "saturated counter");
  h.write(AJR_LANE_REG(0, AJR_CNT_CTRL), AJR_CNT_CTRL_CLEAR);
  h.expect_read(AJR_LANE_REG(0, AJR_CNT_BAD_MARKER), 0, "cleared counter");
  h.expect_read(AJR_LANE_REG(1, AJR_CNT_BAD_MARKER), expected[6], "other lane kept");
}

// Write-triggered pulses, each one cycle long
void test_pulses(Harness& h) {
  unsigned commit_pulses = 0;
  unsigned bank_commit_pulses = 0;
  unsigned bank_writes = 0;
  auto watch = [&]() {
    commit_pulses += h.dut.commit;
    bank_commit_pulses += (h.dut.bank_commit >> 4) & 1;
    bank_writes += (h.dut.bank_wr_valid >> 4) & 1;
  };
  auto traced_write = [&](uint32_t address, uint32_t data) {
    h.dut.psel = 1;
    h.dut.penable = 0;
    h.dut.pwrite = 1;
    h.dut.paddr = address;
    h.dut.pwdata = data;
    h.dut.pstrb = 0xF;
    h.tick();
    watch();
    h.dut.penable = 1;
    h.tick();
    watch();
    h.tick();
    watch();
    h.dut.psel = 0;
    h.dut.penable = 0;
    for (int i = 0; i < 4; i++) {
      h.tick();
      watch();
    }
  };
  traced_write(AJR_COMMIT, AJR_COMMIT_GO);
  h.check(commit_pulses == 1, "commit pulses", commit_pulses, 1);
  traced_write(AJR_LANE_REG(4, AJR_BANK_CTRL), AJR_BANK_CTRL_SW_OWN | AJR_BANK_CTRL_COMMIT);
  h.check(bank_commit_pulses == 1, "bank commit pulses", bank_commit_pulses, 1);
  h.expect_read(AJR_LANE_REG(4, AJR_BANK_CTRL), AJR_BANK_CTRL_SW_OWN, "BANK_CTRL keeps SW_OWN");
  traced_write(AJR_LANE_REG(4, AJR_SHADOW_TAP(5)), 0xFFFFFF9Cu);
  h.check(bank_writes == 1, "bank writes", bank_writes, 1);
  h.check(h.dut.last_bank_wr_kind == 0 && h.dut.last_bank_wr_index == 5 &&
              h.dut.last_bank_wr_data == 0x9C,
          "tap write", h.dut.last_bank_wr_data, 0x9C);
  traced_write(AJR_LANE_REG(4, AJR_SHADOW_ALPHA), 0x77);
  h.check(h.dut.last_bank_wr_kind == 1 && h.dut.last_bank_wr_data == 0x77, "alpha write",
          h.dut.last_bank_wr_data, 0x77);
  traced_write(AJR_LANE_REG(4, AJR_SHADOW_LEVELS), 0x28140CECu);
  h.check(h.dut.last_bank_wr_kind == 2 && h.dut.last_bank_wr_data == 0x28140CECu,
          "levels write", h.dut.last_bank_wr_data, 0x28140CECu);
  h.check(bank_writes == 3, "bank writes", bank_writes, 3);
  traced_write(AJR_LANE_REG(3, AJR_LANE_CTRL), AJR_LANE_CTRL_SOFT_RESET);
  h.check(h.dut.soft_reset == (1u << 3), "soft reset", h.dut.soft_reset, 1u << 3);
  traced_write(AJR_LANE_REG(3, AJR_LANE_CTRL), AJR_LANE_CTRL_RESET);
  h.check(h.dut.soft_reset == 0, "soft reset released", h.dut.soft_reset, 0);
}

// Transfer waits while in reset and starts the first cycle after it
void test_reset_edges(Harness& h) {
  h.write(AJR_CTRL, AJR_CTRL_BOND_EN);
  h.dut.rst_n = 0;
  h.dut.psel = 1;
  h.dut.penable = 0;
  h.dut.pwrite = 0;
  h.dut.paddr = AJR_CTRL;
  h.tick();
  h.dut.penable = 1;
  for (int i = 0; i < 5; i++) {
    h.tick();
    h.check(h.dut.pready == 0, "no ready in reset", h.dut.pready, 0);
  }
  h.dut.psel = 0;
  h.dut.penable = 0;
  h.dut.rst_n = 1;
  h.expect_read(AJR_CTRL, AJR_CTRL_RESET, "CTRL after reset in the first cycle");

  // A read whose setup phase falls in reset is taken in its first access
  // cycle and completes with one more wait state
  h.dut.rst_n = 0;
  h.dut.psel = 1;
  h.dut.penable = 0;
  h.dut.pwrite = 0;
  h.dut.paddr = AJR_ID;
  h.tick();
  h.dut.rst_n = 1;
  h.dut.penable = 1;
  unsigned waits = 0;
  for (;;) {
    h.dut.eval();
    if (h.dut.pready || waits > 4) break;
    h.tick();
    waits++;
  }
  h.check(waits == 2, "wait states after a setup phase in reset", waits, 2);
  h.check(h.dut.prdata == AJR_ID_VALUE, "ID after a setup phase in reset", h.dut.prdata,
          AJR_ID_VALUE);
  h.check(!h.dut.pslverr, "error after a setup phase in reset", h.dut.pslverr, 0);
  h.tick();
  h.dut.psel = 0;
  h.dut.penable = 0;
  h.expect_read(AJR_ID, AJR_ID_VALUE, "ID after the transfer across reset");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Harness h;
  std::mt19937 rng(1);
  h.reset();
  test_reset_values(h);
  test_status_fields(h);
  test_errors(h);
  test_read_write(h, rng);
  test_irq(h);
  test_counters(h);
  test_pulses(h);
  test_reset_edges(h);
  h.dut.final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  if (h.failures != 0) {
    std::printf("%u mismatches\n", h.failures);
    std::printf("TEST FAILED\n");
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
