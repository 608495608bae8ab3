// Top-level tests of ajr_top, selected by +test=NAME
#pragma once

#include <algorithm>
#include <cmath>
#include <cstring>
#include <functional>
#include <map>
#include <string>

#include "ajr_checks.h"
#include "bench.h"

namespace ajr {

struct TestArgs {
  std::string name;
  uint64_t seed = 1;
  int64_t beats = 0;
  double snr_db = 26.0;
  double ppm = 0.0;
  int events = 0;
  std::string variant;
};

inline std::string plusarg(int argc, char** argv, const char* key, const char* fallback) {
  std::string prefix = std::string("+") + key + "=";
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  return fallback;
}

// Register access
struct RegSpec {
  uint16_t offset;
  char type;  // R read-only, W read-write, O write-only, C write-one-to-clear
  uint32_t reset;
  uint32_t mask;  // bits that read back what was written
};

inline std::vector<RegSpec> global_registers(const BuildConfig& cfg) {
  uint32_t identity = 0;
  for (int l = 7; l >= 0; --l) identity = (identity << 4) | uint32_t(l < cfg.lanes ? l : 0xF);
  uint32_t build = uint32_t(cfg.lanes) | uint32_t(cfg.p) << 8 | uint32_t(cfg.taps) << 16 | uint32_t(cfg.pre) << 24;
  return {
      {reg::ID, 'R', 0x414A5258, 0},
      {reg::BUILD, 'R', build, 0},
      {reg::CTRL, 'W', 0x0, 0x7},
      {reg::MAP_SHADOW, 'W', identity, 0xFFFFFFFF},
      {reg::LANES_SHADOW, 'W', uint32_t(cfg.lanes), 0xF},
      {reg::COMMIT, 'O', 0x0, 0},
      {reg::MAP_ACTIVE, 'R', identity, 0},
      {reg::LANES_ACTIVE, 'R', uint32_t(cfg.lanes), 0},
      {reg::IRQ_STATUS, 'C', 0x0, 0},
      {reg::IRQ_ENABLE, 'W', 0x0, 0x7FFF},
      {reg::GROUP_STATUS, 'R', 0x0, 0},
      {reg::FREQ_STATUS, 'R', 0x0, 0},
      {reg::FREQ_CTRL, 'W', 0x80F, 0xF0F},
      {reg::MASTER_STATUS, 'R', 0x0, 0},
      {reg::REPAIR_STATUS, 'R', 0x0, 0},
      {reg::REPAIR_TIMEOUT, 'W', 0x4000, 0xFFFF},
      {reg::RSP_DROPPED, 'R', 0x0, 0},
      {reg::REPAIR_RELEASE, 'O', 0x0, 0},
      {reg::HEALTH_MSE, 'W', 0x400, 0xFFFF},
      {reg::EYE_CTRL, 'W', 0x0, 0xF0},
      {reg::EYE_WINDOW, 'W', 0x100, 0xFFFF},
      {reg::EYE_STATUS, 'R', 0x0, 0},
  };
}

// Registers and fields added for the dead-lane, hold-off, alarm and error-energy rules,
// checked on their own until the register block has them
inline std::vector<RegSpec> added_global_registers(const BuildConfig& cfg) {
  return {
      {reg::HEALTH_CFG, 'W', 0x14040408, 0xFF0F0F0F},
      {reg::REPAIR_HOLDOFF, 'W', 0x0400, 0xFFFF},
      {reg::ACQ_TIMEOUT, 'W', 0x7530, 0xFFFF},
      {reg::HEALTH_ENERGY, 'W', cfg.p >= 128 ? 0xC030u : 0x0030u, 0xFFFF},
  };
}

inline std::vector<RegSpec> lane_registers(const BuildConfig& cfg) {
  std::vector<RegSpec> list = {
      {reg::LANE_CTRL, 'W', 0x3E, 0x3F},
      {reg::FE_OFFSET, 'W', 0x0, 0xFF},
      {reg::FE_TRIM, 'W', 0x80, 0xFF},
      {reg::AGC_CFG, 'W', 0x423, 0xFFF},
      {reg::AGC_GAIN, 'R', 0x80, 0},
      {reg::CDR_CFG, 'W', 0x00100A04, 0x00FF0F0F},
      {reg::CDR_STATUS, 'R', 0x0, 0},
      {reg::BANK_CTRL, 'W', 0x0, 0x1},
      {reg::SHADOW_ALPHA, 'W', 0x9A, 0xFF},
      {reg::SHADOW_LEVELS, 'W', 0x3010F0D0, 0xFFFFFFFF},
      {reg::ACTIVE_ALPHA, 'R', 0x9A, 0},
      {reg::ACTIVE_LEVELS, 'R', 0x3010F0D0, 0},
      {reg::ADAPT_CFG, 'W', 0x0100000B, 0xFFFF000F},
      {reg::CNT_BAD_MARKER, 'R', 0, 0},
      {reg::CNT_CRC_ERR, 'R', 0, 0},
      {reg::CNT_LOCK_LOSS, 'R', 0, 0},
      {reg::CNT_ALIGN_ERR, 'R', 0, 0},
      {reg::CNT_ERASED, 'R', 0, 0},
      {reg::CNT_REPAIRS, 'R', 0, 0},
      {reg::CNT_CTRL, 'O', 0, 0},
      {reg::DESKEW, 'R', 0, 0},
      {reg::HUNT, 'R', 0, 0},
  };
  for (int i = 0; i < cfg.taps; ++i) {
    uint32_t reset = i == cfg.pre ? 0x40 : 0x0;
    list.push_back({uint16_t(reg::SHADOW_TAP + 4 * i), 'W', reset, i == cfg.pre ? 0u : 0xFFu});
    list.push_back({uint16_t(reg::ACTIVE_TAP + 4 * i), 'R', reset, 0});
  }
  return list;
}

// Physical lane that a MAP_ACTIVE value gives logical lane l
inline int mapped_phys(uint32_t map, int logical) { return int((map >> (4 * logical)) & 0xF); }

// Logical lane that a MAP_ACTIVE value puts on physical lane p, or -1
inline int mapped_logical(uint32_t map, int lanes, int phys) {
  for (int l = 0; l < lanes; ++l)
    if (mapped_phys(map, l) == phys) return l;
  return -1;
}

// Physical lane of the CDR master in a MASTER_STATUS value, or -1 without one
inline int master_lane(uint32_t master_status) { return (master_status & 0x10) ? int(master_status & 0xF) : -1; }

// A per-beat monitor for the life of the object. The monitor holds references
// to the caller's frame, so it is removed before they go.
template <class Dut>
class ScopedMonitor {
 public:
  ScopedMonitor(Bench<Dut>& bench, std::function<void()> monitor) : bench_(bench) {
    bench_.set_monitor(std::move(monitor));
  }
  ~ScopedMonitor() { bench_.set_monitor(nullptr); }
  ScopedMonitor(const ScopedMonitor&) = delete;
  ScopedMonitor& operator=(const ScopedMonitor&) = delete;

 private:
  Bench<Dut>& bench_;
};

template <class Dut>
void test_registers_added(Bench<Dut>& bench) {
  const BuildConfig& cfg = bench.cfg();
  for (int p = 0; p < cfg.phys(); ++p) bench.force_signal_detect(p, 0);
  bench.reset();
  bench.run(4);
  for (const RegSpec& r : added_global_registers(cfg)) {
    auto got = bench.apb(false, r.offset);
    if (got.error) bench.fail("read of 0x%04X returned PSLVERR", r.offset);
    if (got.data != r.reset) bench.fail("0x%04X reads 0x%08X after reset, expected 0x%08X", r.offset, got.data, r.reset);
  }
  for (int p = 0; p < cfg.phys(); ++p) {
    uint32_t status = bench.read(reg::lane(p, reg::LANE_STATUS));
    if (status & (reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM | reg::ST_ACQ_TIMEOUT))
      bench.fail("lane %d LANE_STATUS 0x%08X has an alarm set right after reset", p, status);
  }
  for (const RegSpec& r : added_global_registers(cfg)) {
    for (uint32_t pattern : {0xFFFFFFFFu, 0x5A5A5A5Au, 0x0u}) {
      auto w = bench.apb(true, r.offset, pattern);
      if (w.error) bench.fail("write to 0x%04X returned PSLVERR", r.offset);
      uint32_t v = bench.read(r.offset);
      if (v != (pattern & r.mask)) bench.fail("0x%04X wrote 0x%08X read 0x%08X", r.offset, pattern, v);
    }
    bench.write(r.offset, r.reset);
  }
  // Byte strobes on the new field of HEALTH_CFG
  bench.write(reg::HEALTH_CFG, 0x55000000, 0x8);
  uint32_t v = bench.read(reg::HEALTH_CFG);
  if (v != 0x55040408) bench.fail("HEALTH_CFG with strobe 1000 read 0x%08X, expected 0x55040408", v);
  bench.write(reg::HEALTH_CFG, 0x14040408);
  if (bench.apb(false, 0x06C).error == false) bench.fail("read of unmapped 0x006C completed without PSLVERR");
}

template <class Dut>
void test_registers(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  if (args.variant == "added") {
    test_registers_added(bench);
    return;
  }
  // Signal detect low keeps every lane idle, so status reads stay at reset
  for (int p = 0; p < cfg.phys(); ++p) bench.force_signal_detect(p, 0);
  bench.reset();
  bench.run(4);

  // Reset values
  for (const RegSpec& r : global_registers(cfg)) {
    auto got = bench.apb(false, r.offset);
    if (got.error) bench.fail("read of 0x%04X returned PSLVERR", r.offset);
    if (got.data != r.reset) bench.fail("0x%04X reads 0x%08X after reset, expected 0x%08X", r.offset, got.data, r.reset);
  }
  for (int i = 0; i < 64; ++i) {
    uint16_t a = uint16_t(reg::EYE_BIN + 4 * i);
    auto got = bench.apb(false, a);
    if (got.error || got.data != 0) bench.fail("EYE_BIN[%d] reads 0x%08X err %d after reset", i, got.data, got.error);
  }
  for (int p = 0; p < cfg.phys(); ++p)
    for (const RegSpec& r : lane_registers(cfg)) {
      uint16_t a = reg::lane(p, r.offset);
      auto got = bench.apb(false, a);
      if (got.error) bench.fail("read of 0x%04X returned PSLVERR", a);
      if (got.data != r.reset) bench.fail("0x%04X reads 0x%08X after reset, expected 0x%08X", a, got.data, r.reset);
    }
  for (int p = 0; p < cfg.phys(); ++p) {
    uint32_t status = bench.read(reg::lane(p, reg::LANE_STATUS));
    uint32_t live = reg::ST_CDR | reg::ST_MARKER | reg::ST_ALIGNED | reg::ST_MASTER | reg::ST_GOOD;
    if (status & live) bench.fail("lane %d LANE_STATUS 0x%08X shows a live lane without signal", p, status);
  }

  // Unmapped addresses: error on read and on write, nothing changes
  std::vector<uint16_t> unmapped = {0x06C, 0x0FC, 0x200, 0x800, 0xFFC};
  for (int p = 0; p < cfg.phys(); ++p) {
    for (uint16_t o : {0x020, 0x03C, 0x0DC, 0x0EC, 0x100, 0x1FC}) unmapped.push_back(reg::lane(p, uint16_t(o)));
    for (int i = cfg.taps; i < 16; ++i) unmapped.push_back(reg::lane(p, uint16_t(reg::SHADOW_TAP + 4 * i)));
  }
  unmapped.push_back(reg::lane(cfg.phys(), reg::LANE_CTRL));
  unmapped.push_back(reg::lane(cfg.phys(), reg::LANE_STATUS));
  for (uint16_t a : unmapped) {
    if (!bench.apb(false, a).error) bench.fail("read of unmapped 0x%04X completed without PSLVERR", a);
    if (!bench.apb(true, a, 0xFFFFFFFF).error) bench.fail("write to unmapped 0x%04X completed without PSLVERR", a);
  }

  // Read-only registers refuse writes and keep their value
  auto check_ro = [&](uint16_t a, uint32_t expect) {
    if (!bench.apb(true, a, ~expect).error) bench.fail("write to read-only 0x%04X completed without PSLVERR", a);
    uint32_t v = bench.read(a);
    if (v != expect) bench.fail("read-only 0x%04X changed to 0x%08X by a write", a, v);
  };
  for (const RegSpec& r : global_registers(cfg))
    if (r.type == 'R') check_ro(r.offset, r.reset);
  for (const RegSpec& r : lane_registers(cfg))
    if (r.type == 'R') check_ro(reg::lane(0, r.offset), r.reset);

  // Read-write registers: written bits read back, other bits read zero
  for (const RegSpec& r : global_registers(cfg)) {
    if (r.type != 'W' || r.offset == reg::CTRL) continue;
    for (uint32_t pattern : {0xFFFFFFFFu, 0x5A5A5A5Au, 0x0u}) {
      bench.write(r.offset, pattern);
      uint32_t v = bench.read(r.offset);
      if (v != (pattern & r.mask)) bench.fail("0x%04X wrote 0x%08X read 0x%08X", r.offset, pattern, v);
    }
    bench.write(r.offset, r.reset);
  }
  for (const RegSpec& r : lane_registers(cfg)) {
    if (r.type != 'W') continue;
    uint16_t a = reg::lane(cfg.phys() - 1, r.offset);
    for (uint32_t pattern : {0xFFFFFFFFu, 0xA5A5A5A5u, 0x0u}) {
      uint32_t wrote = r.offset == reg::LANE_CTRL ? (pattern & ~1u) : pattern;
      if (r.offset == reg::BANK_CTRL) wrote = pattern & 1u;
      bench.write(a, wrote);
      uint32_t v = bench.read(a);
      uint32_t expect = r.mask ? (wrote & r.mask) : r.reset;
      if (v != expect) bench.fail("0x%04X wrote 0x%08X read 0x%08X, expected 0x%08X", a, wrote, v, expect);
    }
    bench.write(a, r.reset);
  }

  // Byte strobes
  uint32_t before = bench.read(reg::MAP_SHADOW);
  bench.write(reg::MAP_SHADOW, 0xAABBCCDD, 0x5);
  uint32_t after = bench.read(reg::MAP_SHADOW);
  uint32_t expect = (before & 0xFF00FF00) | (0xAABBCCDD & 0x00FF00FF);
  if (after != expect) bench.fail("MAP_SHADOW with strobes 0101 read 0x%08X, expected 0x%08X", after, expect);
  bench.write(reg::MAP_SHADOW, 0x12345678, 0x0);
  if (bench.read(reg::MAP_SHADOW) != expect) bench.fail("a write with no strobes changed MAP_SHADOW");
  bench.write(reg::MAP_SHADOW, before);

  // Address bits 1 and 0 are ignored
  for (uint16_t low = 1; low < 4; ++low) {
    auto got = bench.apb(false, uint16_t(reg::ID + low));
    if (got.error || got.data != 0x414A5258)
      bench.fail("read of 0x%04X: data 0x%08X error %d, expected ID", reg::ID + low, got.data, got.error);
  }
  bench.write(uint16_t(reg::MAP_SHADOW + 2), 0x0F0F0F0F);
  if (bench.read(reg::MAP_SHADOW) != 0x0F0F0F0F) bench.fail("write to MAP_SHADOW + 2 missed MAP_SHADOW");
  bench.write(reg::MAP_SHADOW, before);

  // Write-only registers read zero
  if (bench.read(reg::COMMIT) != 0) bench.fail("COMMIT does not read zero");
  if (bench.read(reg::REPAIR_RELEASE) != 0) bench.fail("REPAIR_RELEASE does not read zero");
  if (bench.read(reg::lane(0, reg::CNT_CTRL)) != 0) bench.fail("CNT_CTRL does not read zero");

  // W1C and irq: an accepted commit of the identity map sets bit 0
  bench.write(reg::IRQ_ENABLE, 0x1);
  bench.write(reg::COMMIT, 1);
  bench.run(8);
  uint32_t status = bench.read(reg::IRQ_STATUS);
  if (!(status & 1)) bench.fail("IRQ_STATUS 0x%08X: commit done not set after an accepted commit", status);
  if (!bench.dut().irq) bench.fail("irq low with commit done set and enabled");
  bench.write(reg::IRQ_STATUS, 0x0);
  if (!(bench.read(reg::IRQ_STATUS) & 1)) bench.fail("writing 0 cleared a W1C bit");
  bench.write(reg::IRQ_STATUS, 0x2);
  if (!(bench.read(reg::IRQ_STATUS) & 1)) bench.fail("writing 1 to another bit cleared commit done");
  bench.write(reg::IRQ_ENABLE, 0x0);
  bench.run(2);
  if (bench.dut().irq) bench.fail("irq high with every cause disabled");
  bench.write(reg::IRQ_ENABLE, 0x1);
  bench.write(reg::IRQ_STATUS, 0x1);
  if (bench.read(reg::IRQ_STATUS) & 1) bench.fail("writing 1 did not clear commit done");
  bench.run(2);
  if (bench.dut().irq) bench.fail("irq high after its cause was cleared");

  // A commit error sets bit 1 and RESULT
  bench.write(reg::LANES_SHADOW, 0);
  bench.write(reg::COMMIT, 1);
  bench.run(8);
  uint32_t result = bench.read(reg::LANES_ACTIVE);
  if (((result >> 16) & 7) != 5 || (result & 0xF) != uint32_t(cfg.lanes))
    bench.fail("lane count 0: LANES_ACTIVE 0x%08X, expected RESULT 5 and count %d", result, cfg.lanes);
  if (!(bench.read(reg::IRQ_STATUS) & 2)) bench.fail("commit error not reported in IRQ_STATUS");
  bench.write(reg::IRQ_STATUS, 0x7FFF);
  bench.write(reg::LANES_SHADOW, uint32_t(cfg.lanes));

  // The main tap ignores writes
  bench.write(reg::lane(0, uint16_t(reg::SHADOW_TAP + 4 * cfg.pre)), 0x11);
  if (bench.read(reg::lane(0, uint16_t(reg::SHADOW_TAP + 4 * cfg.pre))) != 0x40) bench.fail("main tap took a write");

  // A bank loaded by software through the shadow becomes the active bank whole
  const uint16_t bank_ctrl = reg::lane(0, reg::BANK_CTRL);
  std::vector<uint32_t> taps(cfg.taps);
  bench.write(bank_ctrl, 1);
  for (int t = 0; t < cfg.taps; ++t) {
    taps[t] = t == cfg.pre ? 0x40u : uint32_t((t * 7 + 3) & 0x1F);
    bench.write(reg::lane(0, uint16_t(reg::SHADOW_TAP + 4 * t)), taps[t]);
  }
  bench.write(reg::lane(0, reg::SHADOW_ALPHA), 0x80);
  bench.write(reg::lane(0, reg::SHADOW_LEVELS), 0x2A0CF4D6);
  uint32_t active_before = (bench.read(bank_ctrl) >> 8) & 1;
  bench.write(bank_ctrl, 3);
  if (!bench.wait_until([&] { return !(bench.read(bank_ctrl) & (1u << 9)); }, 400))
    bench.fail("bank commit still pending");
  if (((bench.read(bank_ctrl) >> 8) & 1) == active_before) bench.fail("bank commit did not change the active bank");
  for (int t = 0; t < cfg.taps; ++t) {
    uint32_t seen = bench.read(reg::lane(0, uint16_t(reg::ACTIVE_TAP + 4 * t)));
    if (seen != taps[t]) bench.fail("ACTIVE_TAP %d 0x%02X after the commit, loaded 0x%02X", t, seen, taps[t]);
  }
  if (bench.read(reg::lane(0, reg::ACTIVE_ALPHA)) != 0x80) bench.fail("ACTIVE_ALPHA differs from the loaded value");
  if (bench.read(reg::lane(0, reg::ACTIVE_LEVELS)) != 0x2A0CF4D6)
    bench.fail("ACTIVE_LEVELS differs from the loaded value");
  bench.write(bank_ctrl, 0);
}

// Reset with an APB read in the first cycle after rst_n rises
template <class Dut>
void reset_with_access(Bench<Dut>& bench) {
  bench.assert_reset();
  bench.run(3);
  bench.release_reset();
  auto r = bench.apb(false, reg::ID, 0, 0xF, false);
  if (r.error || r.data != 0x414A5258)
    bench.fail("APB read started in the first cycle after reset: data 0x%08X error %d", r.data, r.error);
  if (r.wait_states > 4) bench.fail("APB read after reset waited %d cycles", r.wait_states);
}

// Sampling phase against the partner's symbol grid, in UI, -0.5 to 0.5
template <class Dut>
double phase_error(Bench<Dut>& bench, int phys) {
  double u = bench.channel().sampling_position(phys, bench.cycle(), double(bench.pi_phase(phys)), 0);
  return u - std::round(u);
}

// Lane state as software sees it over APB, for narrowing a failed bring-up
template <class Dut>
void report_lane(Bench<Dut>& bench, int p) {
  const BuildConfig& cfg = bench.cfg();
  uint32_t status = bench.read(reg::lane(p, reg::LANE_STATUS));
  uint32_t gain = bench.read(reg::lane(p, reg::AGC_GAIN));
  uint32_t cdr = bench.read(reg::lane(p, reg::CDR_STATUS));
  uint32_t mse = bench.read(reg::lane(p, reg::MSE));
  uint32_t bad = bench.read(reg::lane(p, reg::CNT_BAD_MARKER));
  uint32_t crc = bench.read(reg::lane(p, reg::CNT_CRC_ERR));
  uint32_t loss = bench.read(reg::lane(p, reg::CNT_LOCK_LOSS));
  uint32_t hunt = bench.read(reg::lane(p, reg::HUNT));
  uint32_t delay = bench.read(reg::lane(p, reg::DESKEW));
  uint32_t alpha = bench.read(reg::lane(p, reg::ACTIVE_ALPHA));
  uint32_t levels = bench.read(reg::lane(p, reg::ACTIVE_LEVELS));
  int32_t integrator = int32_t(cdr << 0) >> 8;
  std::string taps;
  for (int j = 0; j < cfg.taps; ++j) {
    int8_t t = int8_t(bench.read(reg::lane(p, uint16_t(reg::ACTIVE_TAP + 4 * j))) & 0xFF);
    taps += (j ? " " : "") + std::to_string(t);
  }
  bench.note("lane %d: LANE_STATUS 0x%04X (sd %d cdr %d marker %d aligned %d failed %d good %d train %u id %d) "
             "AGC_GAIN %u CDR code %u integrator %d (%.4f codes/beat) MSE %u phase %lld codes, "
             "sampling %.3f UI off the symbol centre, taps %s, bad markers %u, CRC errors %u, lock losses %u, "
             "HUNT 0x%X, DESKEW %u, alpha %u, levels %d %d %d %d",
             p, status, int(status & 1), int(status >> 1 & 1), int(status >> 2 & 1), int(status >> 3 & 1),
             int(status >> 4 & 1), int(status >> 6 & 1), (status >> 9) & 7, reg::status_id(status), gain,
             cdr & 0x3F, integrator, integrator / 65536.0, mse, (long long)bench.pi_phase(p), phase_error(bench, p),
             taps.c_str(), bad, crc, loss, hunt, delay, alpha, int(int8_t(levels)), int(int8_t(levels >> 8)),
             int(int8_t(levels >> 16)), int(int8_t(levels >> 24)));
}

// Eye histogram of one lane: bins with a count, as value range and count
template <class Dut>
void report_eye(Bench<Dut>& bench, int p, int window = 256) {
  bench.write(reg::EYE_WINDOW, uint32_t(window));
  bench.write(reg::EYE_CTRL, 1u | uint32_t(p) << 4);
  bool done = bench.wait_until([&] { return (bench.read(reg::EYE_STATUS) & 2) != 0; }, window + 200);
  if (!done) {
    bench.note("eye scan of lane %d did not finish", p);
    return;
  }
  std::string bins;
  for (int i = 0; i < 64; ++i) {
    uint32_t count = bench.read(uint16_t(reg::EYE_BIN + 4 * i)) & 0xFFFF;
    if (count) bins += " [" + std::to_string(4 * (i - 32)) + "]" + std::to_string(count);
  }
  bench.note("eye of lane %d over %d beats (bin low edge, count):%s", p, window, bins.c_str());
}

// Reset, bring-up and the wait for every active lane to run clean
template <class Dut>
bool link_up(Bench<Dut>& bench, int64_t max_beats, int64_t streak = 1000) {
  reset_with_access(bench);
  bench.bring_up();
  int64_t start = bench.cycle();
  bool ok;
  int64_t trace = bench.trace_interval();
  if (trace > 0) {
    // Periodic register snapshots while waiting
    ok = false;
    while (!ok && bench.cycle() - start < max_beats) {
      ok = bench.wait_all_clean(streak, std::min(trace, max_beats - (bench.cycle() - start)));
      if (!ok)
        for (int p = 0; p < bench.cfg().phys(); ++p) report_lane(bench, p);
    }
  } else {
    ok = bench.wait_all_clean(streak, max_beats);
  }
  if (!ok) {
    for (int p = 0; p < bench.cfg().phys(); ++p) {
      LaneStatus s = bench.status(p);
      bench.note("lane %d: signal %d cdr %d marker %d id %d aligned %d failed %d master %d", p, s.signal_detect,
                 s.cdr_lock, s.marker_lock, s.marker_id, s.aligned, s.failed, s.master);
      report_lane(bench, p);
    }
    bench.note("GROUP_STATUS 0x%08X FREQ_STATUS 0x%08X MASTER_STATUS 0x%08X", bench.read(reg::GROUP_STATUS),
               bench.read(reg::FREQ_STATUS), bench.read(reg::MASTER_STATUS));
    report_eye(bench, 0);
    bench.fail("bonded output not clean on every lane within %lld beats", (long long)max_beats);
  } else {
    bench.note("every lane clean for %lld beats, %lld beats after bring-up", (long long)streak,
               (long long)(bench.cycle() - start));
  }
  return ok;
}

template <class Dut>
void test_traffic(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  if (args.variant == "skew") {
    for (int p = 0; p < cfg.phys(); ++p)
      bench.channel().set_skew(p, int(bench.rng()() % (cfg.skew_beats * cfg.p)), double(bench.rng()() % 100) / 100.0);
  }
  if (!link_up(bench, 60000)) return;
  bench.run(args.beats ? args.beats : 6000);
  for (int l = 0; l < cfg.lanes; ++l)
    if (bench.clean_streak(l) < 1000) bench.fail("lane %d erased or wrong near the end of the run", l);
}

template <class Dut>
void test_skew_64(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  // Lane 0 early, the last logical lane exactly 64 beats later, the marker
  // landing at symbol offset 0 or P - 1 of the word
  int shift = args.variant == "late_offset" ? cfg.p - 1 : 0;
  for (int p = 0; p < cfg.phys(); ++p) bench.channel().set_skew(p, shift, 0.3);
  bench.channel().set_skew(cfg.lanes - 1, shift + cfg.skew_beats * cfg.p, 0.3);
  if (!link_up(bench, 60000)) return;
  bench.run(args.beats ? args.beats : 5000);
}

template <class Dut>
bool locks_on_status(Bench<Dut>& bench, int phys) {
  LaneStatus s = bench.status(phys);
  return s.cdr_lock && s.marker_lock;
}

// Locks of a lane on lm_status a number of cycles after an event, the CDR
// lock only where the event clears it
template <class Dut>
void expect_locks(Bench<Dut>& bench, int phys, bool expected, int after, const char* event, bool cdr_too) {
  LaneStatus s = bench.status(phys);
  if (s.marker_lock != expected)
    bench.fail("lane %d: marker lock %d on lm_status %d cycles after %s, expected %d", phys, s.marker_lock, after,
               event, expected);
  if (cdr_too && s.cdr_lock != expected)
    bench.fail("lane %d: CDR lock %d on lm_status %d cycles after %s, expected %d", phys, s.cdr_lock, after, event,
               expected);
}

template <class Dut>
void test_reset_traffic(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  bench.run(1500);

  // Lane soft reset of a mapped lane, then an APB access right after it ends.
  // The lane registers the bit, so with the write's ready in cycle c it is
  // held from cycle c + 1: its first erased output beat is that of cycle
  // c + 2, its locks fall at the end of cycle c + 1, and the lane manager's
  // copy shows them on lm_status from cycle c + 3.
  int lane = cfg.lanes > 1 ? 1 : 0;
  const char* ready = "the soft reset's ready";
  if (!locks_on_status(bench, lane)) bench.fail("lane %d not locked before its soft reset", lane);
  bench.write(reg::lane(lane, reg::LANE_CTRL), 0x3F);
  expect_locks(bench, lane, true, 1, ready, true);
  bench.run(1);
  bench.set_must_erase(lane, true);
  expect_locks(bench, lane, true, 2, ready, true);
  bench.run(1);
  expect_locks(bench, lane, false, 3, ready, true);
  bench.run(300);
  for (int l = 0; l < cfg.lanes; ++l)
    if (l != lane && bench.clean_streak(l) < 300) bench.fail("lane %d disturbed by another lane's soft reset", l);
  bench.write(reg::lane(lane, reg::LANE_CTRL), 0x3E);
  bench.set_must_erase(lane, false);
  uint32_t id = bench.read(reg::ID);
  if (id != 0x414A5258) bench.fail("ID read right after the soft reset ended: 0x%08X", id);
  if (!bench.wait_all_clean(1000, 40000)) bench.fail("lane %d did not return after its soft reset", lane);

  // Signal detect, on the spare so that no mapped lane fails and starts a
  // repair. The lane registers adc_valid, so a fall in cycle c forces the
  // marker unit to unlock in cycle c + 1 and lm_status shows the lock down
  // from cycle c + 3.
  int spare = cfg.phys() - 1;
  const char* fall = "the first cycle without signal detect";
  if (!locks_on_status(bench, spare)) bench.fail("lane %d not locked before its signal detect falls", spare);
  bench.force_signal_detect(spare, 0);
  for (int after = 1; after <= 3; ++after) {
    bench.run(1);
    expect_locks(bench, spare, after < 3, after, fall, false);
  }
  bench.run(100);
  bench.force_signal_detect(spare, -1);
  for (int l = 0; l < cfg.lanes; ++l)
    if (bench.clean_streak(l) < 100) bench.fail("lane %d disturbed by the spare's loss of signal detect", l);

  // Global reset in mid-traffic
  reset_with_access(bench);
  bench.bring_up();
  if (!bench.wait_all_clean(1000, 60000)) bench.fail("bonded output did not return after a global reset");
}

template <class Dut>
void test_commit_reject(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  uint32_t active = bench.read(reg::MAP_ACTIVE);
  struct Case {
    const char* what;
    uint32_t map;
    uint32_t count;
    uint32_t result;
  };
  uint32_t dup = (active & ~0xF0u) | ((active & 0xF) << 4);          // lanes 0 and 1 on one lane
  uint32_t missing = (active & ~0xFu) | uint32_t(cfg.phys());        // a lane that does not exist
  std::vector<Case> cases = {
      {"two logical lanes on one physical lane", dup, uint32_t(cfg.lanes), 1},
      {"a physical lane that does not exist", missing, uint32_t(cfg.lanes), 2},
      {"lane count zero", active, 0, 5},
      {"lane count above NUM_LANES", active, uint32_t(cfg.lanes + 1), 5},
  };
  if (cfg.lanes < 2) cases.erase(cases.begin());
  for (const Case& c : cases) {
    bench.write(reg::IRQ_STATUS, 0x7FFF);
    bench.write(reg::MAP_SHADOW, c.map);
    bench.write(reg::LANES_SHADOW, c.count);
    bench.write(reg::COMMIT, 1);
    bench.run(8);
    uint32_t lanes = bench.read(reg::LANES_ACTIVE);
    uint32_t map = bench.read(reg::MAP_ACTIVE);
    uint32_t irq = bench.read(reg::IRQ_STATUS);
    if (((lanes >> 16) & 7) != c.result) bench.fail("%s: RESULT %u, expected %u", c.what, (lanes >> 16) & 7, c.result);
    if (map != active || (lanes & 0xF) != uint32_t(cfg.lanes)) bench.fail("%s: active map or count changed", c.what);
    if (!(irq & 2) || (irq & 1)) bench.fail("%s: IRQ_STATUS 0x%08X", c.what, irq);
    bench.run(200);
  }
  bench.write(reg::MAP_SHADOW, active);
  bench.write(reg::LANES_SHADOW, uint32_t(cfg.lanes));
  for (int l = 0; l < cfg.lanes; ++l)
    if (bench.clean_beats(l) == 0 || bench.clean_streak(l) < 800) bench.fail("lane %d disturbed by a rejected commit", l);
}

// The partner sends logical lane l on the spare too, and software moves l
template <class Dut>
void test_planned_switch(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  int logical = cfg.lanes - 1, spare = cfg.lanes;
  bench.partner().send(spare, logical, bench.cycle() + 8);
  bool ready = bench.wait_until(
      [&] {
        LaneStatus s = bench.status(spare);
        return s.aligned && s.marker_id == logical;
      },
      30000);
  if (!ready) {
    bench.fail("spare never aligned with the duplicated ID %d", logical);
    return;
  }
  if (bench.status(logical).failed) bench.fail("the duplicate ID failed the mapped lane");
  int64_t erased_before = bench.erased_beats(logical);
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  map = (map & ~(0xFu << (4 * logical))) | uint32_t(spare) << (4 * logical);
  bench.write(reg::MAP_SHADOW, map);
  bench.write(reg::COMMIT, 1);
  bench.run(8);
  uint32_t result = bench.read(reg::LANES_ACTIVE);
  if ((result >> 16) & 7) bench.fail("planned switch rejected with RESULT %u", (result >> 16) & 7);
  if (bench.read(reg::MAP_ACTIVE) != map) bench.fail("MAP_ACTIVE does not show the switch");
  bench.run(3000);
  if (bench.erased_beats(logical) != erased_before)
    bench.fail("planned switch erased %lld beats of lane %d", (long long)(bench.erased_beats(logical) - erased_before),
               logical);
}

// Loss of signal on one lane with signal detect kept high for a while
template <class Dut>
void test_loss_of_signal(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  int lane = 0;
  LaneFault& fault = bench.channel().fault(lane);
  fault.loss_from = bench.cycle() + 50;
  fault.detect_delay = 200;
  bench.run(3000);
  for (int l = 1; l < cfg.lanes; ++l)
    if (bench.clean_streak(l) < 2500) bench.fail("lane %d disturbed by lane 0's loss of signal", l);
  if (bench.clean_streak(lane) > 0) bench.fail("lane 0 delivers clean beats without a signal");
}

// One-UI phase jump, ramped through the PI over `ramp` beats or as a step
template <class Dut>
void test_phase_jump(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  int lane = 0;
  LaneFault& fault = bench.channel().fault(lane);
  fault.jump_beat = bench.cycle() + 50;
  fault.jump_ui = 1.0;
  fault.jump_ramp_beats = args.variant == "step" ? 0 : 8;
  bench.run(cfg.marker_period * 3);
  for (int l = 1; l < cfg.lanes; ++l)
    if (bench.clean_streak(l) < cfg.marker_period * 2) bench.fail("lane %d disturbed by lane 0's phase jump", l);
}

// A payload lane's delay drifts under traffic and its clock recovery follows,
// so its symbols stay where they were. The slow drift (+2 UI and back at a
// quarter UI per marker period) moves the lane by 16 codes against the common
// phase between two good markers, plus at most 7 codes of tracking error in
// the jitter runs, so the phase watch stays under its 32 codes, the markers
// stay good and the eye open, and no beat of any lane may be erased. On the
// master (variant master) the common phase follows the drift, so every other
// lane moves by those 16 codes instead, and again nothing may be erased. The
// fast drift (one UI over half a marker period) lies between two markers, so
// the watch's sum reaches a whole UI and must fire. The lane is then erased
// until it has locked on two good markers and rejoined at the group's read
// of the second. No alarm can come once a marker has passed after the drift,
// so that read comes at the latest for the second marker after the drift,
// 41 + 1 + (DESKEW_DEPTH - 1) + 2 beats after its ADC word (data path,
// aligner rotation, largest delay, read). Centred on a marker (variant
// fast_straddle), the drift gives the watch half a UI on each side, right at
// its limit, so the lane may be erased or not, and the same bound holds.
template <class Dut>
void test_skew_drift(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const bool straddle = args.variant == "fast_straddle";
  const bool fast = args.variant == "fast" || straddle;
  const bool on_master = args.variant == "master";
  if (!link_up(bench, 60000)) return;

  // Drift a mapped lane that is not the master, unless the variant asks for
  // the master. A fast walk of the master fires every other lane's watch, as
  // the phase watch's rules say, so the fast drift stays off the master.
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  uint32_t master_status = bench.read(reg::MASTER_STATUS);
  int master = master_lane(master_status);
  int logical = -1;
  for (int l = cfg.lanes - 1; l >= 0 && logical < 0; --l)
    if ((mapped_phys(map, l) == master) == on_master) logical = l;
  if (logical < 0) {
    bench.fail("no mapped lane %s the master (MAP_ACTIVE 0x%08X, MASTER_STATUS 0x%08X)",
               on_master ? "is" : "other than", map, master_status);
    return;
  }
  const int lane = mapped_phys(map, logical);
  const int still = mapped_phys(map, logical == 0 ? 1 : 0);
  bench.note("drifting physical lane %d (logical %d), master %d", lane, logical, master);

  // ADC beat in which the lane's next marker arrives
  double position = bench.channel().sampling_position(lane, bench.cycle(), double(bench.pi_phase(lane)), 0);
  int64_t partner_beat = int64_t(std::floor(position / cfg.p));
  int64_t next_marker =
      bench.cycle() + bench.partner().marker_at_or_before(partner_beat) + cfg.marker_period - partner_beat;

  // Schedule
  LaneFault& fault = bench.channel().fault(lane);
  int64_t start, end, stop;
  if (fast) {
    start = straddle ? next_marker + cfg.marker_period - cfg.marker_period / 4 : next_marker + 200;
    fault.jump_beat = start;
    fault.jump_ramp_beats = cfg.marker_period / 2;
    fault.jump_ui = 1.0;
    end = start + fault.jump_ramp_beats;
    stop = end + 4 * cfg.marker_period;
  } else {
    start = bench.cycle() + 100;
    fault.jump_beat = start;
    fault.jump_ramp_beats = 8 * cfg.marker_period;
    fault.jump_ui = 2.0;
    fault.return_beat = start + fault.jump_ramp_beats + cfg.marker_period;
    fault.return_ramp_beats = fault.jump_ramp_beats;
    fault.return_ui = -2.0;
    end = fault.return_beat + fault.return_ramp_beats;
    stop = end + cfg.marker_period;
  }

  // Per-cycle record: erasures and marker lock of the drifting lane, and on
  // every lane the largest movement against the common phase since its last
  // marker, which is what its watch sums
  const int phys = cfg.phys();
  auto relative = [&](int p) { return bench.pi_phase(p) - bench.ref_phase(); };
  std::vector<int64_t> erased_before(cfg.lanes);
  for (int l = 0; l < cfg.lanes; ++l) erased_before[l] = bench.erased_beats(l);
  int64_t erased_seen = erased_before[logical];
  int64_t first_erased = -1, last_erased = -1, first_fall = -1, falls = 0;
  bool locked = bench.status(lane).marker_lock;
  std::vector<int64_t> marker_seen(phys, -1), snapshot(phys), widest(phys, 0), markers_after_end;
  for (int p = 0; p < phys; ++p) snapshot[p] = relative(p);
  ScopedMonitor<Dut> monitor(bench, [&] {
    for (int p = 0; p < phys; ++p) {
      double now_position = bench.channel().sampling_position(p, bench.cycle(), double(bench.pi_phase(p)), 0);
      int64_t now_beat = int64_t(std::floor(now_position / cfg.p));
      if (now_beat != marker_seen[p] && bench.partner().is_marker(now_beat)) {
        marker_seen[p] = now_beat;
        snapshot[p] = relative(p);
        if (p == lane && bench.cycle() > end) markers_after_end.push_back(bench.cycle());
      }
      widest[p] = std::max<int64_t>(widest[p], std::llabs(relative(p) - snapshot[p]));
    }
    if (bench.erased_beats(logical) != erased_seen) {
      erased_seen = bench.erased_beats(logical);
      if (first_erased < 0) first_erased = bench.cycle();
      last_erased = bench.cycle();
    }
    bool now = bench.status(lane).marker_lock;
    if (locked && !now) {
      ++falls;
      if (first_fall < 0) first_fall = bench.cycle();
    }
    locked = now;
  });

  // The lane's phase against a still lane must follow the delay
  auto apart = [&] { return bench.pi_phase(lane) - bench.pi_phase(still); };
  auto check_follow = [&](const char* when, int64_t from, double ui) {
    int64_t moved = apart() - from;
    int64_t expected = std::llround(-64.0 * ui);
    bench.note("lane %d moved %lld codes against lane %d %s (delay %+.1f UI)", lane, (long long)moved, still, when,
               ui);
    if (std::llabs(moved - expected) > 16)
      bench.fail("lane %d moved %lld codes against lane %d %s, expected %lld", lane, (long long)moved, still, when,
                 (long long)expected);
  };
  while (bench.cycle() < start) bench.step();
  int64_t base = apart();

  if (fast && !straddle) {
    // The watch must fire before the marker after the drift retakes its snapshot
    while (bench.cycle() < next_marker + cfg.marker_period && first_fall < 0) bench.step();
    if (first_fall < 0) {
      bench.fail("lane %d kept its marker lock through a one-UI drift within one marker period", lane);
    } else {
      uint32_t status = bench.read(reg::lane(lane, reg::LANE_STATUS));
      bench.note("lane %d lost marker lock %lld beats into the drift, LANE_STATUS 0x%05X", lane,
                 (long long)(first_fall - start), status);
      if (!(status & reg::ST_PHASE_ALARM)) bench.fail("lane %d lost marker lock without PHASE_ALARM", lane);
    }
  }
  if (fast) {
    while (bench.cycle() < end + 500) bench.step();
    check_follow("after the drift", base, 1.0);
  } else {
    while (bench.cycle() < fault.return_beat) bench.step();
    check_follow("at the far end of the drift", base, 2.0);
  }
  while (bench.cycle() < stop) bench.step();
  if (!fast) check_follow("back at the start", base, 0.0);

  // Erasures
  for (int l = 0; l < cfg.lanes; ++l) {
    if (l == logical) continue;
    int64_t erased = bench.erased_beats(l) - erased_before[l];
    if (erased) bench.fail("lane %d erased %lld beats while physical lane %d drifted", l, (long long)erased, lane);
  }
  int64_t erased = bench.erased_beats(logical) - erased_before[logical];
  int64_t widest_other = 0;
  for (int p = 0; p < phys; ++p)
    if (p != lane) widest_other = std::max(widest_other, widest[p]);
  bench.note("drifting lane: %lld erased beats, %lld marker lock losses, largest movement against the common phase "
             "between two markers %lld codes (other lanes %lld)",
             (long long)erased, (long long)falls, (long long)widest[lane], (long long)widest_other);
  if (!fast || falls == 0) {
    if (erased || falls)
      bench.fail("lane %d erased %lld beats and lost marker lock %lld times %s", lane, (long long)erased,
                 (long long)falls, fast ? "with no marker lock loss" : "in a slow drift");
    if (straddle) bench.note("lane %d's watch did not fire", lane);
  } else {
    // Between two markers the drift ends before the hunt's candidate, so the
    // watch fires once
    if (!straddle && falls != 1) bench.fail("lane %d lost marker lock %lld times", lane, (long long)falls);
    if (markers_after_end.size() < 2) {
      bench.fail("fewer than two markers reached lane %d after its drift", lane);
      return;
    }
    int64_t second = markers_after_end[1];
    int64_t relock_bound = second + 41 + cfg.deskew_depth + 2;
    bench.note("first erased beat %lld and last %lld beats after the drift started, second marker after the drift "
               "%lld, relock bound %lld",
               (long long)(first_erased < 0 ? -1 : first_erased - start),
               (long long)(last_erased < 0 ? -1 : last_erased - start), (long long)(second - start),
               (long long)(relock_bound - start));
    if (first_erased >= 0 && first_erased < start) bench.fail("lane %d erased before its drift started", lane);
    if (last_erased > relock_bound)
      bench.fail("lane %d still erased %lld beats after the second marker after its drift (bound %lld)", lane,
                 (long long)(last_erased - second), (long long)(relock_bound - second));
  }
}

// Fractional phase step of +0.25 UI on one payload lane, and -0.25 UI three
// marker periods later, on a locked lane. The lane rides each step in
// quality hold, with its marker lock kept. Below 25 dB the channel alone
// leaves wrong symbols, so the scoreboard then fails only shifted or foreign
// words, and the lane's phase and CDR lock show a slip.
template <class Dut>
void test_phase_step(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const double snr = args.snr_db;
  const bool strict = snr >= 25.0;
  bench.channel().set_snr(26.0);
  if (!link_up(bench, 60000)) return;
  bench.set_strict(strict);
  if (snr != 26.0) {
    bench.channel().set_snr(snr);
    bench.run(2000);
  }

  // Step a payload lane that is not the master, so the common phase does not
  // follow it
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  uint32_t master_status = bench.read(reg::MASTER_STATUS);
  int master = master_lane(master_status);
  int logical = cfg.lanes - 1;
  while (logical > 0 && mapped_phys(map, logical) == master) --logical;
  int lane = mapped_phys(map, logical);
  int delay = int(bench.read(reg::lane(lane, reg::DESKEW)) & 0xFF);

  // Bound on the last erased beat after a step: closed eye, the first marker
  // of the restarted hunt, its confirming marker one period later, the data
  // path to the deskew buffer and the group's read of that marker. The 8
  // beats cover the crossbar and output registers, which no rule gives.
  const int k = cfg.k;
  const int window = std::max(2, (32 + k - 1) / k);
  const int closed_eye = 3 + window + 2 + 1;
  const int64_t bound = closed_eye + 2 * int64_t(cfg.marker_period) + 41 + delay + 2 + 8;
  bench.note("stepping physical lane %d (logical %d) at %.2f dB (%s scoreboard), master %d, DESKEW %d, K %d, "
             "recovery bound %lld beats",
             lane, logical, snr, strict ? "strict" : "counting", master, delay, k, (long long)bound);

  std::vector<int64_t> erased_before(cfg.lanes);
  for (int l = 0; l < cfg.lanes; ++l) erased_before[l] = bench.erased_beats(l);
  int64_t symbols_before = bench.symbols_checked(), errors_before = bench.symbol_errors();

  // Per-beat record of the stepped lane
  struct Window {
    int plus4 = 0, minus4 = 0, largest = 0;
    int64_t last_erased = -1, erased = 0;
    int cdr_drops = 0, marker_drops = 0;
    int64_t first_beat = -1, last_beat = -1, window_errors = 0;
  };
  Window windows[2];
  int current = -1;
  int64_t step_at = 0;
  const int64_t error_window = 256 + 41 + delay + 2 + 8;
  int64_t errors_seen = bench.lane_symbol_errors(logical);
  int64_t last_phase = bench.pi_phase(lane);
  int64_t erased_seen = bench.erased_beats(logical);
  LaneStatus last_status = bench.status(lane);
  ScopedMonitor<Dut> monitor(bench, [&] {
    int64_t phase = bench.pi_phase(lane);
    int step = int(phase - last_phase);
    last_phase = phase;
    LaneStatus s = bench.status(lane);
    if (current >= 0) {
      Window& w = windows[current];
      w.largest = std::max(w.largest, std::abs(step));
      if (s.signal_detect && s.cdr_lock) {
        if (step == 4) ++w.plus4;
        if (step == -4) ++w.minus4;
      }
      if (bench.erased_beats(logical) != erased_seen) {
        w.erased += bench.erased_beats(logical) - erased_seen;
        w.last_erased = bench.cycle();
        w.last_beat = bench.next_output_beat() - 1;
        if (w.first_beat < 0) w.first_beat = w.last_beat;
      }
      if (last_status.cdr_lock && !s.cdr_lock) ++w.cdr_drops;
      if (last_status.marker_lock && !s.marker_lock) ++w.marker_drops;
      if (bench.cycle() < step_at + error_window) w.window_errors += bench.lane_symbol_errors(logical) - errors_seen;
    }
    erased_seen = bench.erased_beats(logical);
    errors_seen = bench.lane_symbol_errors(logical);
    last_status = s;
  });

  // Mean phase code of the lane over `beats`
  auto mean_phase = [&](int beats) {
    double sum = 0.0;
    for (int i = 0; i < beats; ++i) {
      bench.step();
      sum += double(bench.pi_phase(lane));
    }
    return sum / beats;
  };

  // A +0.25 UI offset makes the lane sample 0.25 UI later in the partner's
  // stream. A higher phase samples later, so the loop must take 16 codes off
  // the phase: the code moves down first, and up again after the -0.25 UI
  // step. A slip shows as a whole UI (64 codes) more or less.
  const double step_ui[2] = {0.25, -0.25};
  const int want_codes[2] = {-16, 16};
  const int64_t period = 3 * int64_t(cfg.marker_period);
  LaneFault& fault = bench.channel().fault(lane);
  for (int i = 0; i < 2; ++i) {
    double before = mean_phase(512);
    int64_t at = bench.cycle() + 1;
    bench.run(1);
    // The offset changes in the word sampled at `at`, as a step
    if (i == 0) {
      fault.jump_beat = at;
      fault.jump_ramp_beats = 0;
      fault.jump_ui = step_ui[0];
    } else {
      fault.jump_ui += step_ui[1];
    }
    current = i;
    step_at = at;
    bench.run(2000);
    uint32_t riding = bench.read(reg::lane(lane, reg::LANE_STATUS));
    double after = mean_phase(512);
    bench.run(period - 2515 - 1000);
    int64_t erased_late = bench.erased_beats(logical);
    bench.run(1000);
    uint32_t settled = bench.read(reg::lane(lane, reg::LANE_STATUS));
    const Window& w = windows[i];
    double moved = after - before;

    // Erased payload span of the step, the marker beats inside it left out
    int64_t span = 0;
    if (w.first_beat >= 0)
      for (int64_t b = w.first_beat; b <= w.last_beat; ++b) span += bench.partner().is_marker(b) ? 0 : 1;
    bench.note("step %+.2f UI at beat %lld: phase moved %+.2f codes (expected %+d), %d steps of +4 and %d of -4 "
               "codes while CDR-locked, largest step %d, %lld beats erased, last erased %lld beats after the step, "
               "erased payload span %lld beats (%lld to %lld), %d CDR lock drops, %d marker lock drops, %lld wrong "
               "symbols within %lld beats of the step, LANE_STATUS 0x%05X 2,000 beats on and 0x%05X at the end",
               step_ui[i], (long long)at, moved, want_codes[i], w.plus4, w.minus4, w.largest, (long long)w.erased,
               (long long)(w.last_erased < 0 ? -1 : w.last_erased - at), (long long)span, (long long)w.first_beat,
               (long long)w.last_beat, w.cdr_drops, w.marker_drops, (long long)w.window_errors,
               (long long)error_window, riding, settled);

    // A quarter-UI step is ridden in quality hold: marker lock kept and the
    // lane erased for at most one marker period plus a 256-beat transient and the 128-cycle wait
    const int64_t span_limit = cfg.marker_period + 384;
    if (w.marker_drops)
      bench.fail("step %+.2f UI: lane %d lost its marker lock %d times on lm_status", step_ui[i], lane, w.marker_drops);
    if ((riding & (reg::ST_CDR | reg::ST_MARKER)) != (reg::ST_CDR | reg::ST_MARKER))
      bench.fail("step %+.2f UI: LANE_STATUS 0x%05X of lane %d 2,000 beats after the step, expected CDR and marker "
                 "lock",
                 step_ui[i], riding, lane);
    const uint32_t up = reg::ST_CDR | reg::ST_MARKER | reg::ST_ALIGNED | reg::ST_GOOD;
    const uint32_t down = reg::ST_FAILED | reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM;
    if ((settled & up) != up || (settled & down))
      bench.fail("step %+.2f UI: LANE_STATUS 0x%05X of lane %d at the end of the step, expected locked, aligned and "
                 "good without an alarm",
                 step_ui[i], settled, lane);
    if (span > span_limit)
      bench.fail("step %+.2f UI: logical lane %d erased over %lld payload beats, beyond MARKER_PERIOD + 384 = %lld",
                 step_ui[i], logical, (long long)span, (long long)span_limit);
    if (!strict && w.window_errors > 32)
      bench.fail("step %+.2f UI: %lld wrong symbols left unflagged on logical lane %d within %lld beats of the step",
                 step_ui[i], (long long)w.window_errors, logical, (long long)error_window);
    if (std::fabs(moved - want_codes[i]) > 4.0)
      bench.fail("step %+.2f UI: lane %d phase moved %+.2f codes, expected %+d within 4", step_ui[i], lane, moved,
                 want_codes[i]);
    if (w.cdr_drops)
      bench.fail("step %+.2f UI: lane %d lost CDR lock %d times", step_ui[i], lane, w.cdr_drops);
    if (w.last_erased >= 0 && w.last_erased - at > bound)
      bench.fail("step %+.2f UI: lane %d erased %lld beats after the step, beyond the bound of %lld", step_ui[i],
                 logical, (long long)(w.last_erased - at), (long long)bound);
    // A word of P symbols at SER 1e-4 is wrong too often for a clean streak
    // of 1,000 beats, so below 25 dB the lane need only be unerased
    if (strict && bench.clean_streak(logical) < 1000)
      bench.fail("lane %d not clean at the end of the step", logical);
    if (bench.erased_beats(logical) != erased_late)
      bench.fail("lane %d erased in the last 1,000 beats of the step", logical);
  }
  current = -1;

  std::string erased;
  for (int l = 0; l < cfg.lanes; ++l)
    erased += " " + std::to_string(l) + ":" + std::to_string(bench.erased_beats(l) - erased_before[l]);
  int64_t checked = bench.symbols_checked() - symbols_before, wrong = bench.symbol_errors() - errors_before;
  bench.note("erased beats per logical lane since the first step:%s; %lld of %lld payload symbols wrong (SER %.3g) "
             "at %.2f dB",
             erased.c_str(), (long long)wrong, (long long)checked, double(wrong) / double(std::max<int64_t>(1, checked)),
             snr);
  for (int l = 0; l < cfg.lanes; ++l)
    if (l != logical && bench.erased_beats(l) != erased_before[l])
      bench.fail("lane %d erased %lld beats by another lane's phase step", l,
                 (long long)(bench.erased_beats(l) - erased_before[l]));
}

// The partner's frequency sweeps past what 4 codes a beat can follow and
// back, once each way. Every lane is pushed against the clamp together, so
// their phases stay together and no phase watch sees a walk. The loop then
// falls behind by the excess, and the bench's step check sees every code in
// every beat.
template <class Dut>
void test_phase_clamp(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const int phys = cfg.phys();
  std::string log;
  if (!check_phase_unwrap(log)) bench.fail("phase unwrap self-check");
  std::printf("%s", log.c_str());
  if (!link_up(bench, 60000)) return;

  // Sweep: up to the peak over `ramp` beats, held, and back to 0 ppm
  const double codes_per_ppm = 64.0 * cfg.p * 1e-6;
  const double peak_codes = 4.4;
  const double peak_ppm = peak_codes / codes_per_ppm;
  const int ramp = args.beats > 0 ? int(args.beats) : 1000;
  const int hold = 24;
  const int64_t recover_beats = 8 * int64_t(cfg.marker_period);
  bench.note("sweeping the partner to %+.0f ppm (%.2f codes a beat) and back, %d beats each way, held %d beats",
             peak_ppm, peak_codes, ramp, hold);

  // Per lane: runs of exact 4-code steps while CDR-locked, lock drops
  struct Record {
    int run = 0, run_sign = 0, longest_plus = 0, longest_minus = 0;
    int64_t plus4 = 0, minus4 = 0;
    int cdr_drops = 0, marker_drops = 0;
  };
  std::vector<Record> records(phys);
  double ppm_now = 0.0;
  std::vector<int64_t> last_phase(phys);
  std::vector<LaneStatus> last_status(phys);
  for (int p = 0; p < phys; ++p) {
    last_phase[p] = bench.pi_phase(p);
    last_status[p] = bench.status(p);
  }
  std::vector<int64_t> erased_before(cfg.lanes);
  for (int l = 0; l < cfg.lanes; ++l) erased_before[l] = bench.erased_beats(l);
  ScopedMonitor<Dut> monitor(bench, [&] {
    for (int p = 0; p < phys; ++p) {
      Record& r = records[p];
      int step = int(bench.pi_phase(p) - last_phase[p]);
      last_phase[p] = bench.pi_phase(p);
      LaneStatus s = bench.status(p);
      int sign = (s.signal_detect && s.cdr_lock && std::abs(step) == 4) ? (step > 0 ? 1 : -1) : 0;
      r.run = sign != 0 && sign == r.run_sign ? r.run + 1 : (sign != 0 ? 1 : 0);
      r.run_sign = sign;
      if (sign > 0) {
        ++r.plus4;
        r.longest_plus = std::max(r.longest_plus, r.run);
      } else if (sign < 0) {
        ++r.minus4;
        r.longest_minus = std::max(r.longest_minus, r.run);
      }
      if (last_status[p].cdr_lock && !s.cdr_lock) {
        ++r.cdr_drops;
        bench.note("lane %d lost CDR lock at %+.0f ppm", p, ppm_now);
      }
      if (last_status[p].marker_lock && !s.marker_lock) ++r.marker_drops;
      last_status[p] = s;
    }
  });

  // Sampling error of a lane against the partner's symbol grid, in codes
  auto lag = [&](int p) { return 64.0 * phase_error(bench, p); };

  // A fast partner is sampled earlier and earlier, so +ppm drives the codes
  // down (-4 steps) and -ppm drives them up
  for (int sign : {+1, -1}) {
    for (int i = 1; i <= ramp; ++i) {
      ppm_now = sign * peak_ppm * i / ramp;
      bench.channel().set_frequency(ppm_now, bench.cycle());
      bench.step();
    }
    std::vector<double> lag_before(phys);
    for (int p = 0; p < phys; ++p) lag_before[p] = lag(p);
    bench.run(hold);
    std::string lags;
    for (int p = 0; p < phys; ++p) {
      char text[48];
      std::snprintf(text, sizeof text, " %d:%+.1f", p, lag(p) - lag_before[p]);
      lags += text;
    }
    bench.note("at %+.0f ppm for %d beats, each lane's sampling error moved by (codes)%s", sign * peak_ppm, hold,
               lags.c_str());
    for (int i = ramp - 1; i >= 0; --i) {
      ppm_now = sign * peak_ppm * i / ramp;
      bench.channel().set_frequency(ppm_now, bench.cycle());
      bench.step();
    }

    // A loop held at the clamp falls behind until its lock drops, and every
    // lane does so at once, so the group may go down before they rejoin.
    // F then holds the frequency of the sweep until no lane has been
    // healthy for 8,192 beats, and the lanes seeded from it may not lock
    // before it is cleared, so the bound allows two marker periods more
    // than that and a cold lock.
    uint32_t freq = bench.read(reg::FREQ_STATUS), master_status = bench.read(reg::MASTER_STATUS);
    bench.note("after the %s sweep: F %+.3f codes a beat, MASTER_STATUS 0x%02X", sign > 0 ? "upward" : "downward",
               double(int32_t(freq << 10) >> 10) / 65536.0, master_status);
    bench.allow_group_down(true);
    int64_t back = bench.cycle();
    bool clean = bench.wait_all_clean(1000, recover_beats);
    bench.allow_group_down(false);
    bench.note("every lane %s %lld beats after the %s sweep", clean ? "clean again" : "still not clean",
               (long long)(bench.cycle() - back), sign > 0 ? "upward" : "downward");
    if (!clean)
      bench.fail("bonded output not clean on every lane within %lld beats after the sweep", (long long)recover_beats);
  }

  // Every lane must have ridden the clamp both ways while CDR-locked
  for (int p = 0; p < phys; ++p) {
    const Record& r = records[p];
    bench.note("lane %d: %lld steps of +4 and %lld of -4 codes while CDR-locked, longest runs %d and %d, %d CDR "
               "and %d marker lock drops",
               p, (long long)r.plus4, (long long)r.minus4, r.longest_plus, r.longest_minus, r.cdr_drops,
               r.marker_drops);
    if (r.longest_plus < 8 || r.longest_minus < 8)
      bench.fail("lane %d took no run of 8 steps of +4 and of -4 codes while CDR-locked", p);
  }
  std::string erased;
  for (int l = 0; l < cfg.lanes; ++l)
    erased += " " + std::to_string(l) + ":" + std::to_string(bench.erased_beats(l) - erased_before[l]);
  bench.note("erased beats per logical lane during the sweeps:%s", erased.c_str());
}

// The ADC beat in which the partner's next marker reaches physical lane p
template <class Dut>
int64_t next_marker_word(Bench<Dut>& bench, int p) {
  const BuildConfig& cfg = bench.cfg();
  double position = bench.channel().sampling_position(p, bench.cycle(), double(bench.pi_phase(p)), 0);
  int64_t partner_beat = int64_t(std::floor(position / cfg.p));
  return bench.cycle() + bench.partner().marker_at_or_before(partner_beat) + cfg.marker_period - partner_beat;
}

// A marker-locked payload lane has its clock recovery switched off just after
// a marker, which disarms its phase watch and holds it on the common phase,
// while its data moves by one UI. With CDR_EN set again it locks on the
// neighbouring symbol before its next marker, so its symbols have moved by
// one. From the lock loss on it must stay erased at least until that marker
// has passed, because the marker is no longer at the lane's locked position.
// The data moves slowly enough that the fast quality checks at their reset
// values do not fire.
template <class Dut>
void test_relock(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;

  uint32_t map = bench.read(reg::MAP_ACTIVE);
  int master = master_lane(bench.read(reg::MASTER_STATUS));
  int logical = cfg.lanes - 1;
  while (logical > 0 && mapped_phys(map, logical) == master) --logical;
  const int lane = mapped_phys(map, logical);
  const int still = mapped_phys(map, logical == 0 ? 1 : 0);
  const int delay = int(bench.read(reg::lane(lane, reg::DESKEW)) & 0xFF);

  // Start just after a marker of the lane
  int64_t marker = next_marker_word(bench, lane);
  while (bench.cycle() < marker + 64) bench.step();
  const int64_t next = marker + cfg.marker_period;
  const int ramp = cfg.marker_period / 3;
  bench.note("relock of physical lane %d (logical %d), master %d, DESKEW %d, still lane %d, next marker at beat %lld",
             lane, logical, master, delay, still, (long long)next);

  // Per-beat record of the lane
  int64_t fall = -1, rise = -1, marker_fall = -1;
  int64_t unflagged = 0;
  LaneStatus last = bench.status(lane);
  int64_t erased_other = bench.erased_beats(logical == 0 ? 1 : 0);
  ScopedMonitor<Dut> monitor(bench, [&] {
    LaneStatus s = bench.status(lane);
    if (last.cdr_lock && !s.cdr_lock && fall < 0) fall = bench.cycle();
    if (!last.cdr_lock && s.cdr_lock && fall >= 0 && rise < 0) rise = bench.cycle();
    if (last.marker_lock && !s.marker_lock && marker_fall < 0) marker_fall = bench.cycle();
    last = s;
    bool counted = fall >= 0 && bench.cycle() >= fall + 8 && bench.cycle() <= next + 41 + delay;
    if (counted && bench.dut().m_axis_tvalid && !get_bits(bench.dut().m_axis_tuser, logical, 1)) ++unflagged;
  });

  auto position = [&](int p) {
    return bench.channel().sampling_position(p, bench.cycle(), double(bench.pi_phase(p)), 0);
  };
  double lane_start = position(lane), still_start = position(still);

  // Clock recovery off, the data moves one UI, clock recovery on
  bench.write(reg::lane(lane, reg::LANE_CTRL), 0x3A);
  LaneFault& fault = bench.channel().fault(lane);
  fault.jump_beat = bench.cycle() + 1;
  fault.jump_ramp_beats = ramp;
  fault.jump_ui = 1.0;
  while (bench.cycle() < fault.jump_beat + ramp + 32) bench.step();
  int64_t enabled = bench.cycle();
  bench.write(reg::lane(lane, reg::LANE_CTRL), 0x3E);
  bool relocked = bench.wait_until([&] { return rise >= 0; }, std::max<int64_t>(0, next - bench.cycle()));
  bench.run(200);
  double shift = (position(lane) - lane_start) - (position(still) - still_start);
  bench.note("CDR_EN cleared at beat %lld and set at %lld: CDR lock fell at %lld and rose at %lld, marker lock fell "
             "at %lld, the lane's symbols moved by %+.2f UI against lane %d",
             (long long)(fault.jump_beat - 1), (long long)enabled, (long long)fall, (long long)rise,
             (long long)marker_fall, shift, still);

  // The sequence must have happened, or the test shows nothing
  if (fall < 0) bench.fail("lane %d kept CDR lock with its clock recovery off", lane);
  if (!relocked) bench.fail("lane %d did not take CDR lock again before its next marker", lane);
  if (std::fabs(shift - 1.0) > 0.25) bench.fail("lane %d's symbols moved %+.2f UI, not one UI", lane, shift);

  // Erased from the lock loss until the marker after the relock has been
  // read. The 8 beats cover the crossbar and output registers.
  while (bench.cycle() <= next + 41 + delay) bench.step();
  bench.note("lane %d: %lld unflagged beats from its CDR lock loss to its next marker's read", logical,
             (long long)unflagged);
  if (unflagged)
    bench.fail("lane %d left %lld beats unflagged after its CDR lock loss and before its next marker", logical,
               (long long)unflagged);
  if (!bench.wait_all_clean(1000, 4 * int64_t(cfg.marker_period)))
    bench.fail("lane %d not clean again within four marker periods of its next marker", logical);
  if (bench.erased_beats(logical == 0 ? 1 : 0) != erased_other)
    bench.fail("lane %d erased by lane %d's relock", logical == 0 ? 1 : 0, lane);
}

// Every lane but one loses its signal
template <class Dut>
void test_one_lane_left(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  int keep = cfg.lanes - 1;
  for (int p = 0; p < cfg.phys(); ++p) {
    if (p == keep) continue;
    bench.channel().fault(p).loss_from = bench.cycle() + 50 + 100 * p;
    bench.channel().fault(p).detect_delay = 100;
  }
  bench.run(3 * cfg.marker_period);
  if (bench.clean_streak(keep) < 2 * cfg.marker_period)
    bench.fail("the last healthy lane %d stopped delivering clean beats", keep);
}

// The CDR master loses its signal 40 beats into a step of the partner's
// frequency to ppm, and the role must have moved 200 beats later. The lane
// must carry a logical lane of map, the MAP_ACTIVE value, because the loss of
// the spare would touch no payload. Returns MASTER_STATUS as read then.
template <class Dut>
uint32_t fail_master_during_step(Bench<Dut>& bench, int lane, double ppm, uint32_t map) {
  if (mapped_logical(map, bench.cfg().lanes, lane) < 0)
    bench.fail("master lane %d carries no logical lane (MAP_ACTIVE 0x%08X)", lane, map);
  int64_t now = bench.cycle();
  bench.channel().set_frequency(ppm, now + 20);
  bench.channel().fault(lane).loss_from = now + 60;
  bench.channel().fault(lane).detect_delay = 50;
  bench.run(200);
  uint32_t next = bench.read(reg::MASTER_STATUS);
  if (!(next & 0x10) || int(next & 0xF) == lane) bench.fail("master not handed over (MASTER_STATUS 0x%08X)", next);
  return next;
}

// Moves the CDR master off the spare onto the lane of logical lane 0, by
// PREF_MASTER and 200 beats of soft reset of the spare, and lets it settle.
// Returns the new master lane, or -1 if the role did not move there.
template <class Dut>
int move_master_off_spare(Bench<Dut>& bench, int spare, uint32_t map) {
  int target = mapped_phys(map, 0);
  bench.write(reg::FREQ_CTRL, 0x800u | uint32_t(target));
  bench.write(reg::lane(spare, reg::LANE_CTRL), 0x3F);
  bench.run(200);
  bench.write(reg::lane(spare, reg::LANE_CTRL), 0x3E);
  bench.write(reg::FREQ_CTRL, 0x80F);
  uint32_t master = bench.read(reg::MASTER_STATUS);
  bench.note("master moved from the spare (physical %d) to physical %d (MASTER_STATUS 0x%08X)", spare, target, master);
  if (master_lane(master) != target) {
    bench.fail("master not moved onto physical lane %d (MASTER_STATUS 0x%08X)", target, master);
    return -1;
  }
  bench.run(2000);
  return target;
}

// Frequency step while the CDR master loses its signal, with the master
// first moved onto a lane that carries payload
template <class Dut>
void test_master_fail_step(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  uint32_t master = bench.read(reg::MASTER_STATUS);
  if (!(master & 0x10)) {
    bench.fail("no CDR master elected with the link up (MASTER_STATUS 0x%08X)", master);
    return;
  }
  int lane = int(master & 0xF);
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  int failed_logical = mapped_logical(map, cfg.lanes, lane);
  bench.note("master after bring-up: physical %d, logical %d (MASTER_STATUS 0x%08X, MAP_ACTIVE 0x%08X)", lane,
             failed_logical, master, map);
  if (failed_logical < 0) {
    lane = move_master_off_spare(bench, lane, map);
    if (lane < 0) return;
    failed_logical = 0;
  }

  int64_t now = bench.cycle();
  uint32_t next = fail_master_during_step(bench, lane, 100.0, map);
  bench.run(3 * cfg.marker_period);
  for (int l = 0; l < cfg.lanes; ++l)
    if (l != failed_logical && bench.clean_streak(l) < 2 * cfg.marker_period)
      bench.fail("lane %d lost clean output through the step and the handoff", l);
  std::printf("master lane %d (logical %d) failed during a %+.0f ppm step at %.2f dB: master now 0x%08X, clean "
              "streaks of the other lanes checked over %lld beats, %d check failures\n",
              lane, failed_logical, 100.0, args.snr_db, next, (long long)(bench.cycle() - now), bench.errors());
}

// Swap guard G of the interface specification, in edges, with one ACS step per stage
inline int64_t swap_guard(const BuildConfig& cfg) { return cfg.mlse_block + 2 * cfg.mlse_overlap + 8; }

// ADC word of a lane that carries symbol `symbol` of the partner's stream, and
// that symbol's place in it, from the lane's phase as it stands. Sample k of a
// word samples the symbol nearest its position, as the lane is locked.
template <class Dut>
int64_t adc_word_of_symbol(Bench<Dut>& bench, int phys, int64_t symbol, int* index) {
  const int p = bench.cfg().p;
  auto first = [&](int64_t w) {
    return std::llround(bench.channel().sampling_position(phys, w, double(bench.pi_phase(phys)), 0));
  };
  int64_t word = symbol / p;
  while (first(word) > symbol) --word;
  while (first(word + 1) <= symbol) ++word;
  *index = int(symbol - first(word));
  return word;
}

// One aimed swap: its first word on the new bank against the marker's first
// ADC word, and the lane's cover property that it must hit
struct SwapAim {
  int offset;
  const char* label;
};
constexpr SwapAim kSwapAims[] = {
    {-1, "c_swap_word_before_marker"},
    {0, "c_swap_on_marker_word"},
    {1, "c_swap_word_after_marker"},
};

// Software bank swaps on lane 0 aimed, one per marker period, at the word
// before the marker's first ADC word, that word and the word after it. The
// interface specification fixes the first word on the new bank as the word on
// adc_data at the edge where the COMMIT write completes. No port shows that
// word, so the covered run checks each landing by the lane's cover property
// of its aim (COVERS in the test file). The test makes no other swap near a
// marker on any lane: bring-up loads its banks more than 100 words from any
// marker, and SW_OWN then holds off every LMS swap.
template <class Dut>
void test_marker_on_swap(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const int lane = 0;
  const uint16_t bank_ctrl = reg::lane(lane, reg::BANK_CTRL);

  // The late variant delays lane 0 by P - 2 symbols, which puts the marker's
  // first symbol in the last NUM_PRE samples of its ADC word, where the
  // equalizer's beat already belongs to the next word
  if (args.variant == "late") bench.channel().set_skew(lane, cfg.p - 2, 0.3);

  // Bring-up between the partner's first two markers
  reset_with_access(bench);
  int64_t first_marker = bench.partner().marker_at_or_before(bench.cycle() + cfg.marker_period);
  while (bench.cycle() < first_marker + 100) bench.step();
  bench.bring_up();
  for (int p = 0; p < cfg.phys(); ++p) bench.write(reg::lane(p, reg::BANK_CTRL), 1);
  int64_t owned = bench.cycle();
  if (owned > first_marker + cfg.marker_period - 100) {
    bench.fail("bring-up ended in cycle %lld, too close to the marker of beat %lld", (long long)owned,
               (long long)(first_marker + cfg.marker_period));
    return;
  }
  if (!bench.wait_all_clean(1000, 60000)) {
    bench.fail("bonded output not clean on every lane within 60000 beats");
    return;
  }
  uint32_t align_before = bench.read(reg::lane(lane, reg::CNT_ALIGN_ERR));
  int64_t erased_before = bench.erased_beats(0);

  int swaps = 0;
  int64_t last_swap = owned;
  for (const SwapAim& aim : kSwapAims) {
    uint32_t alpha = (swaps & 1) ? 0x9A : 0x99;
    int64_t marker = bench.partner().marker_at_or_before(bench.cycle()) + cfg.marker_period;
    if (marker - bench.cycle() < 400) marker += cfg.marker_period;
    while (bench.cycle() < marker - 300) bench.step();

    // New alpha in the shadow, then the bank as it stands
    int64_t started = bench.cycle();
    bench.write(reg::lane(lane, reg::SHADOW_ALPHA), alpha);
    int64_t write_beats = bench.cycle() - started;
    uint32_t before = bench.read(bank_ctrl);
    if ((before & (1u << 9)) || !(before & 1)) {
      bench.fail("lane %d: BANK_CTRL 0x%08X before the aimed commit, expected SW_OWN set and no swap pending", lane,
                 before);
      return;
    }
    bench.run(100);

    // Commit started so that it completes in the beat of the aimed word
    int index = 0;
    int64_t marker_word = adc_word_of_symbol(bench, lane, marker * cfg.p, &index);
    int64_t target = marker_word + aim.offset;
    int64_t start = target - (write_beats - 1);
    if (start <= bench.cycle() || target - owned < swap_guard(cfg) || target - last_swap < swap_guard(cfg)) {
      bench.fail("aimed word %lld too close to cycle %lld, to SW_OWN or to the last swap", (long long)target,
                 (long long)bench.cycle());
      return;
    }
    while (bench.cycle() < start) bench.step();
    bench.write(bank_ctrl, 3);
    int64_t completed = bench.cycle() - 1;
    if (completed != target) {
      bench.fail("COMMIT write completed in cycle %lld, aimed at %lld", (long long)completed, (long long)target);
      return;
    }

    // The next read finds the swap done, the active bank flipped and the new alpha
    uint32_t after = bench.read(bank_ctrl);
    bool done = !(after & (1u << 9)) && ((after ^ before) & (1u << 8));
    if (!done)
      bench.fail("bank swap committed in cycle %lld not done in the next read (BANK_CTRL 0x%08X, 0x%08X before)",
                 (long long)completed, after, before);
    uint32_t active = bench.read(reg::lane(lane, reg::ACTIVE_ALPHA)) & 0x1FF;
    if (active != alpha)
      bench.fail("bank swap next to marker beat %lld took alpha 0x%X, expected 0x%X", (long long)marker, active, alpha);
    bench.note("bank swap on ADC word %lld, %+d from the word of marker beat %lld (its first symbol at index %d), "
               "for %s",
               (long long)target, aim.offset, (long long)marker, index, aim.label);
    if (args.variant == "late" && index < cfg.p - cfg.pre)
      bench.fail("the marker's first symbol is at index %d of its word, not in the last %d", index, cfg.pre);
    if (done && active == alpha) {
      bench.cover("bank swap at a marker word");
      if (aim.offset == 0) bench.cover("bank swap on a marker beat");
    }
    last_swap = completed;
    ++swaps;
    bench.run(cfg.marker_period / 2);
  }

  bench.write(bank_ctrl, 0);
  bench.run(2 * cfg.marker_period);
  bench.note("%d aimed bank swaps, SW_OWN set on every lane from cycle %lld", swaps, (long long)owned);
  if (bench.read(reg::lane(lane, reg::CNT_ALIGN_ERR)) != align_before) bench.fail("lane %d dropped from alignment", lane);
  if (bench.erased_beats(0) != erased_before) bench.fail("logical lane 0 erased after the link came up");
}

// Two group marker reads: every lane aligned at the first, and the lanes from
// physical 3 up dropped by their soft reset at the second
template <class Dut>
void test_marker_reads(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  const int phys = cfg.phys();
  const int held_from = 3;
  if (phys <= held_from) {
    bench.fail("the build has no physical lane from %d up to hold in soft reset", held_from);
    return;
  }
  if (!link_up(bench, 60000)) return;
  int64_t up = bench.cycle();
  std::vector<int64_t> erased_at_up(cfg.lanes);
  for (int l = 0; l < cfg.lanes; ++l) erased_at_up[l] = bench.erased_beats(l);

  // Aligned bits on lm_status in the output's marker beat of each read
  std::vector<std::vector<bool>> reads;
  std::vector<int64_t> read_cycles;
  int64_t counted = bench.marker_reads();
  ScopedMonitor<Dut> monitor(bench, [&] {
    if (bench.marker_reads() == counted) return;
    counted = bench.marker_reads();
    std::vector<bool> aligned(phys);
    for (int p = 0; p < phys; ++p) aligned[p] = bench.status(p).aligned;
    reads.push_back(aligned);
    read_cycles.push_back(bench.cycle());
  });
  auto wait_read = [&](size_t count) {
    if (bench.wait_until([&] { return reads.size() >= count; }, cfg.marker_period + 100)) return true;
    bench.fail("no group marker read within %d beats", cfg.marker_period + 100);
    return false;
  };

  // First read, every lane aligned and no lane erased since the link came up
  if (!wait_read(1)) return;
  for (int p = 0; p < phys; ++p)
    if (!reads[0][p]) bench.fail("lane %d not aligned at the first group marker read", p);
  for (int l = 0; l < cfg.lanes; ++l)
    if (bench.erased_beats(l) != erased_at_up[l])
      bench.fail("lane %d erased between the link coming up and the first marker read", l);

  // Lanes from 3 up into soft reset, then the second read
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  for (int p = held_from; p < phys; ++p) bench.write(reg::lane(p, reg::LANE_CTRL), 0x3F);
  if (!wait_read(2)) return;
  for (int p = 0; p < phys; ++p)
    if (reads[1][p] != (p < held_from))
      bench.fail("lane %d %s at the second group marker read", p, reads[1][p] ? "aligned" : "not aligned");

  // The held lanes stay erased, the others run on clean
  for (int l = 0; l < cfg.lanes; ++l)
    if (mapped_phys(map, l) >= held_from) bench.set_must_erase(l, true);
  bench.run(200);
  for (int l = 0; l < cfg.lanes; ++l)
    if (mapped_phys(map, l) < held_from && bench.erased_beats(l) != erased_at_up[l])
      bench.fail("lane %d erased while the lanes from %d up were held in soft reset", l, held_from);
  bench.note("group marker reads at the output in cycles %lld and %lld, the link up in cycle %lld",
             (long long)read_cycles[0], (long long)read_cycles[1], (long long)up);
}

// Lane repair through the link manager
template <class Dut>
void test_repair(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  LinkManager& lm = bench.link_manager();
  lm.set_policy(LinkManager::Policy::accept, 40);
  if (args.variant == "stale") lm.send_stale_next(true);
  if (args.variant == "slow_ready") lm.set_ready_probability(0.05);
  bench.write(reg::CTRL, 0x7);
  bench.write(reg::IRQ_ENABLE, 0x7FFF);

  int events = args.events ? args.events : 1;
  int64_t worst = 0;
  for (int e = 0; e < events; ++e) {
    // Fail a mapped lane chosen at random
    uint32_t map = bench.read(reg::MAP_ACTIVE);
    int logical = int(bench.rng()() % cfg.lanes);
    int phys = mapped_phys(map, logical);
    LaneFault& fault = bench.channel().fault(phys);
    fault = LaneFault{};
    fault.loss_from = bench.cycle() + 20;
    fault.detect_delay = int(bench.rng()() % 300);
    int64_t failed_at = bench.cycle() + 20;
    bench.run(40);
    // Restored means every lane clean again
    bool ok = bench.wait_all_clean(200, 30000);
    int64_t took = bench.cycle() - failed_at;
    worst = std::max(worst, took);
    if (!ok) {
      bench.fail("event %d: logical %d on physical %d not restored", e, logical, phys);
      return;
    }
    bench.note("event %d: logical %d moved off physical %d, restored after %lld beats", e, logical, phys,
               (long long)took);
    // The lost lane comes back, clean, as the next spare
    fault.loss_to = bench.cycle();
    bench.partner().send(phys, -1, bench.cycle() + 8);
    bench.run(2000 + bench.rng()() % 3000);
  }
  if (args.variant == "stale" && !(bench.read(reg::IRQ_STATUS) & (1u << 13)))
    bench.fail("stale response not reported by IRQ_RSP_DROPPED");
  std::printf("repair time: worst %lld beats from the loss of signal to full output (target 10000 after spare lock)\n",
              (long long)worst);
  if (worst > 10000) bench.fail("repair took %lld beats", (long long)worst);
}

// Repair cases: refused, timed out, a second failure, a commit onto the spare
template <class Dut>
void test_repair_cases(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  LinkManager& lm = bench.link_manager();
  const std::string& v = args.variant;
  if (v == "refused") lm.set_policy(LinkManager::Policy::refuse, 30);
  if (v == "timeout") lm.set_policy(LinkManager::Policy::silent, 0);
  if (v == "second_failure" || v == "reserved_commit") lm.set_policy(LinkManager::Policy::accept, 3000);
  if (v == "timeout") bench.write(reg::REPAIR_TIMEOUT, 2000);
  bench.write(reg::CTRL, 0x7);
  bench.write(reg::IRQ_STATUS, 0x7FFF);

  int spare = cfg.lanes;
  bench.channel().fault(0).loss_from = bench.cycle() + 20;
  bench.channel().fault(0).detect_delay = 100;
  bool requested = bench.wait_until([&] { return !lm.requests().empty(); }, 20000);
  if (!requested) {
    bench.fail("no remap request after lane 0 lost its signal");
    return;
  }
  RemapRequest req = lm.requests().front();
  if (req.logical != 0 || req.failed != 0 || req.spare != spare)
    bench.fail("request (%d, %d, %d), expected (0, 0, %d)", req.logical, req.failed, req.spare, spare);

  if (v == "refused") {
    // A refusal leaves lane 0 failed, so the request is raised again until
    // software clears REPAIR_EN
    bool seen = bench.wait_until([&] { return (bench.read(reg::IRQ_STATUS) & (1u << 3)) != 0; }, 6000);
    if (!seen) bench.fail("refused repair not reported in IRQ_STATUS");
    if (!bench.wait_until([&] { return lm.requests().size() >= 2; }, 2000))
      bench.fail("no new request after the refusal while lane 0 stays failed");
    bench.write(reg::CTRL, 0x5);
    bench.run(200);
    size_t requests = lm.requests().size();
    bench.run(2000);
    if (lm.requests().size() != requests) bench.fail("requests raised with REPAIR_EN clear");
    if (bench.read(reg::lane(spare, reg::LANE_STATUS)) & reg::ST_RESERVED) bench.fail("spare still reserved");
    if (bench.read(reg::REPAIR_STATUS) & 1) bench.fail("repair still outstanding");
    if (bench.clean_streak(0) != 0) bench.fail("failed lane 0 delivers clean beats");
    for (int l = 1; l < cfg.lanes; ++l)
      if (bench.clean_streak(l) < 2000) bench.fail("lane %d disturbed", l);
    return;
  }

  if (v == "timeout") {
    bool seen = bench.wait_until([&] { return (bench.read(reg::IRQ_STATUS) & (1u << 4)) != 0; }, 6000);
    if (!seen) bench.fail("repair timeout not reported in IRQ_STATUS");
    bench.run(20);
    if (bench.read(reg::REPAIR_STATUS) & 1) bench.fail("repair still outstanding after the timeout");
    // Both lanes are held: no new request until software releases them
    bench.run(2000);
    if (lm.requests().size() != 1) bench.fail("%zu requests while the lanes are held", lm.requests().size());
    if (bench.clean_streak(0) != 0) bench.fail("failed lane 0 delivers clean beats");
    for (int l = 1; l < cfg.lanes; ++l)
      if (bench.clean_streak(l) < 2000) bench.fail("lane %d disturbed", l);
    bench.write(reg::REPAIR_RELEASE, 1);
    if (!bench.wait_until([&] { return lm.requests().size() >= 2; }, 20000))
      bench.fail("no new request after the held lanes were released");
    else if (lm.requests()[1].logical != 0 || lm.requests()[1].failed != 0 || lm.requests()[1].spare != spare)
      bench.fail("request after the release (%d, %d, %d), expected (0, 0, %d)", lm.requests()[1].logical,
                 lm.requests()[1].failed, lm.requests()[1].spare, spare);
    return;
  }

  if (v == "reserved_commit") {
    bench.run(50);
    uint32_t map = bench.read(reg::MAP_ACTIVE);
    uint32_t bad = (map & ~0xF0u) | uint32_t(spare) << 4;
    bench.write(reg::MAP_SHADOW, bad);
    bench.write(reg::COMMIT, 1);
    bench.run(8);
    uint32_t lanes = bench.read(reg::LANES_ACTIVE);
    if (((lanes >> 16) & 7) != 3) bench.fail("commit onto the reserved spare: RESULT %u, expected 3", (lanes >> 16) & 7);
    if (bench.read(reg::MAP_ACTIVE) != map) bench.fail("active map changed by a rejected commit");
    bench.write(reg::MAP_SHADOW, map);
    if (!bench.wait_all_clean(200, 20000)) bench.fail("repair did not complete after the rejected commit");
    return;
  }

  // Every other mapped lane fails while the first repair is outstanding, so
  // no spare is left and no mapped lane stays aligned. The group forms from
  // whatever mapped lanes are aligned, and the repair must not need another
  // healthy lane for its spare to align.
  if (cfg.lanes < 2) return;
  bench.allow_group_down(true);
  for (int l = 1; l < cfg.lanes; ++l) {
    bench.channel().fault(l).loss_from = bench.cycle() + 100;
    bench.channel().fault(l).detect_delay = 50;
  }
  bench.run(1500);
  uint32_t repair = bench.read(reg::REPAIR_STATUS);
  if (!(repair & 1)) bench.fail("first repair no longer outstanding (REPAIR_STATUS 0x%08X)", repair);
  if (lm.requests().size() != 1) bench.fail("a second request went out while one was outstanding");
  bool first_done = bench.wait_until([&] { return bench.clean_streak(0) >= 200; }, 20000);
  if (!first_done) bench.fail("first repair did not complete with every other mapped lane failed");
  // Lane 0 recovers as the spare and a pending repair takes it, then the
  // other lanes come back and their pending repairs end
  bench.channel().fault(0).loss_to = bench.cycle();
  bench.partner().send(0, -1, bench.cycle() + 8);
  if (!bench.wait_until([&] { return lm.requests().size() >= 2; }, 40000))
    bench.fail("no second request once lane 0 recovered as a spare");
  if (cfg.lanes == 2) {
    if (!bench.wait_all_clean(200, 40000)) bench.fail("second repair did not complete once lane 0 recovered");
    if (lm.requests().size() != 2) bench.fail("%zu requests, expected 2", lm.requests().size());
    return;
  }
  for (int l = 1; l < cfg.lanes; ++l) bench.channel().fault(l).loss_to = bench.cycle();
  if (!bench.wait_all_clean(200, 60000)) bench.fail("output not restored once the failed lanes came back");
}

// Active lane count changed under traffic
template <class Dut>
void test_lane_count(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  int count = cfg.lanes - 1;
  int64_t erased_before = bench.erased_beats(0);
  bench.write(reg::LANES_SHADOW, uint32_t(count));
  bench.write(reg::COMMIT, 1);
  // Cycles from the completion of the COMMIT write to the first output beat
  // with the leaving lane erased
  int latency = 0;
  while (latency < 64 && !(bench.dut().m_axis_tvalid && get_bits(bench.dut().m_axis_tuser, count, 1))) {
    bench.step();
    ++latency;
  }
  std::printf("lane count commit: lane %d erased at the output %d cycles after the COMMIT write completed (bound 4)\n",
              count, latency);
  if (latency > 4) bench.fail("lane %d erased %d cycles after the commit, expected within 4", count, latency);
  bench.set_active_count(count);
  // TUSER of the leaving lane in the eight beats that follow, for the log
  std::string trace;
  for (int i = 0; i < 8; ++i) {
    bench.step();
    trace += get_bits(bench.dut().m_axis_tuser, count, 1) ? '1' : '0';
  }
  std::printf("lane count commit: TUSER[%d] in the 8 beats up to cycle %lld: %s\n", count, (long long)bench.cycle(),
              trace.c_str());
  bench.run(1992);
  if ((bench.read(reg::LANES_ACTIVE) & 0xF) != uint32_t(count)) bench.fail("lane count not committed");
  // The joining lane may leave unflagged from the beat the commit takes
  // effect, so the bench counts it as active from the write on
  bench.write(reg::LANES_SHADOW, uint32_t(cfg.lanes));
  bench.write(reg::COMMIT, 1);
  bench.set_active_count(cfg.lanes);
  if (!bench.wait_all_clean(500, 20000)) bench.fail("lane %d did not rejoin", count);
  if (count > 0 && bench.erased_beats(0) != erased_before) bench.fail("lane 0 erased by a lane count change");
}

// The spare carries a duplicate of a mapped lane's ID
template <class Dut>
void test_duplicate_id(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  int spare = cfg.lanes;
  bench.write(reg::IRQ_STATUS, 0x7FFF);
  bench.partner().send(spare, 0, bench.cycle() + 8);
  bool locked = bench.wait_until([&] { return bench.status(spare).marker_lock && bench.status(spare).marker_id == 0; }, 20000);
  if (!locked) {
    bench.fail("spare never locked to the duplicated ID 0");
    return;
  }
  bench.run(100);
  if (!(bench.read(reg::IRQ_STATUS) & (1u << 9))) bench.fail("duplicate lane ID not reported");
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  if (cfg.lanes >= 2) {
    uint32_t bad = (map & ~0xF0u) | uint32_t(spare) << 4;  // lane 1 onto the ID-0 spare
    bench.write(reg::MAP_SHADOW, bad);
    bench.write(reg::COMMIT, 1);
    bench.run(8);
    uint32_t lanes = bench.read(reg::LANES_ACTIVE);
    if (((lanes >> 16) & 7) != 4) bench.fail("commit with two ID-0 lanes: RESULT %u, expected 4", (lanes >> 16) & 7);
    bench.write(reg::MAP_SHADOW, map);
  }
  if (bench.read(reg::MAP_ACTIVE) != map) bench.fail("active map changed");
  bench.run(2000);
  for (int l = 0; l < cfg.lanes; ++l)
    if (bench.clean_streak(l) < 2000) bench.fail("lane %d disturbed by the duplicate ID", l);
}

// The partner restarts its marker sequence: the group goes down and re-forms
template <class Dut>
void test_partner_restart(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  int64_t now = bench.cycle();
  bench.allow_group_down(true);
  bench.allow_stale_phase(true);
  bench.partner().restart(now + 500, now + 500 + cfg.marker_period / 3, 0x55);
  if (!bench.wait_until([&] { return !bench.group_seen(); }, 3 * cfg.marker_period))
    bench.note("group stayed up across the restart");
  if (!bench.wait_all_clean(500, 60000)) bench.fail("group did not re-form after the partner restarted");
}

// A spare held dark at a frequency offset keeps its place in the window
template <class Dut>
void test_dark_spare(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  double ppm = args.ppm != 0.0 ? args.ppm : 200.0;
  bench.channel().set_frequency(ppm, 0);
  int spare = cfg.lanes;
  bench.channel().fault(spare).loss_from = 0;
  if (!link_up(bench, 80000)) return;
  bench.run(args.beats ? args.beats : 330000);
  bench.channel().fault(spare).loss_to = bench.cycle();
  bench.run(5000);
  bench.link_manager().set_policy(LinkManager::Policy::accept, 40);
  bench.write(reg::CTRL, 0x7);
  bench.channel().fault(0).loss_from = bench.cycle() + 20;
  int64_t start = bench.cycle() + 20;
  // The repair is timed from the loss of signal to full output, so the wait
  // starts once lane 0 has stopped delivering clean beats
  if (!bench.wait_until([&] { return bench.clean_streak(0) == 0; }, 2000)) {
    bench.fail("lane 0 still clean 2,000 beats after its loss of signal");
    return;
  }
  if (!bench.wait_all_clean(200, 20000)) bench.fail("repair onto the long-dark spare did not complete");
  if (bench.link_manager().requests().empty()) bench.fail("output restored without a remap request");
  std::printf("repair onto a spare dark for %lld beats at %+.0f ppm: %lld beats (target 10000 after spare lock)\n",
              (long long)(args.beats ? args.beats : 330000), ppm, (long long)(bench.cycle() - start));
}

// Symbol error rate against the floating-point model
template <class Dut>
void test_ser(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  ChannelConfig channel;
  std::vector<std::pair<double, double>> model;
  for (double snr = 18.0; snr <= 21.01; snr += 0.5) {
    channel.snr_db = snr;
    FloatLinkResult r = float_link_ser(channel, cfg.p, 12000 * 160 / cfg.p, 3000, args.seed);
    model.push_back({snr, r.ser});
    std::printf("model SER at %.2f dB: %.3g (%lld symbols)\n", snr, r.ser, (long long)r.symbols);
  }
  double model_snr = interpolate_snr(model, 1e-4);
  if (std::isnan(model_snr)) {
    bench.fail("model SER curve does not cross 1e-4");
    return;
  }
  double rtl_snr = model_snr + 0.3;
  std::printf("model SNR at SER 1e-4: %.2f dB, RTL measured at %.2f dB\n", model_snr, rtl_snr);
  bench.channel().set_snr(rtl_snr + 6.0);
  bench.set_strict(false);
  if (!link_up(bench, 60000, 500)) return;
  bench.channel().set_snr(rtl_snr);
  bench.run(2000);
  int64_t errors0 = bench.symbol_errors(), symbols0 = bench.symbols_checked();
  bench.run(args.beats ? args.beats : 20000);
  double ser = double(bench.symbol_errors() - errors0) / double(std::max<int64_t>(1, bench.symbols_checked() - symbols0));
  std::printf("RTL SER at %.2f dB (model SNR for 1e-4 plus 0.3 dB): %.3g over %lld symbols, target at most 1e-4\n",
              rtl_snr, ser, (long long)(bench.symbols_checked() - symbols0));
  if (ser > 1e-4) bench.fail("RTL SER %.3g above 1e-4 at 0.3 dB above the model's SNR", ser);
}

// Jitter tracking: +200 ppm, 0.2 UIpp at 2 MHz, no slip, RMS phase error
template <class Dut>
void test_jitter(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  double ppm = args.ppm != 0.0 ? args.ppm : 200.0;
  bench.channel().set_frequency(ppm, 0);
  bench.channel().set_jitter(0.2, 2e6);
  if (!link_up(bench, 80000)) return;
  int64_t symbols = args.beats ? args.beats * cfg.p : 10000000;
  int64_t beats = symbols / cfg.p;
  // Phase error: the sampling position against the symbol grid, taken about
  // the lane's own mean offset (a circular mean over the first 2,000 beats)
  const double two_pi = 2 * 3.141592653589793;
  std::vector<double> centre(cfg.lanes, 0.0), sum(cfg.lanes, 0.0), sum2(cfg.lanes, 0.0);
  std::vector<double> c(cfg.lanes, 0.0), sn(cfg.lanes, 0.0);
  std::vector<int64_t> count(cfg.lanes, 0);
  int64_t slips = 0;
  for (int64_t b = 0; b < beats; ++b) {
    bench.step();
    for (int p = 0; p < cfg.lanes; ++p) {
      double u = bench.channel().sampling_position(p, bench.cycle(), double(bench.pi_phase(p)), 0);
      if (b < 2000) {
        c[p] += std::cos(two_pi * u);
        sn[p] += std::sin(two_pi * u);
        if (b == 1999) centre[p] = std::atan2(sn[p], c[p]) / two_pi;
        continue;
      }
      double e = u - centre[p];
      e -= std::round(e);
      if (std::fabs(e) > 0.45) ++slips;
      sum[p] += e;
      sum2[p] += e * e;
      ++count[p];
    }
  }
  double worst = 0.0;
  for (int p = 0; p < cfg.lanes; ++p) {
    if (!count[p]) continue;
    double mean = sum[p] / double(count[p]);
    double rms = std::sqrt(std::max(0.0, sum2[p] / double(count[p]) - mean * mean));
    worst = std::max(worst, rms);
  }
  if (slips) bench.fail("%lld beats with a phase error beyond 0.45 UI", (long long)slips);
  int64_t errors = bench.errors();
  std::printf("jitter tracking at %+.0f ppm, 0.2 UIpp at 2 MHz: worst RMS phase error %.4f UI over %lld symbols per lane (target 0.02), %lld check failures\n",
              ppm, worst, (long long)symbols, (long long)errors);
  if (worst >= 0.02) bench.fail("RMS phase error %.4f UI", worst);
}

// Jitter tracking on every lane at a given SNR and offset sign. The link comes
// up at 26 dB and the channel then drops to the test's SNR, because at SER
// 1e-4 a word of 160 symbols is clean only 98.4 % of the time, so no lane
// would get the clean streak that the bring-up waits for.
// Variant "counted" leaves the scoreboard to the symbol count below 26 dB, so
// only a word with more than a quarter of its symbols wrong fails there.
template <class Dut>
void test_jitter_lanes(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const int phys = cfg.phys();
  double ppm = args.ppm != 0.0 ? args.ppm : 200.0;
  double snr = args.snr_db;
  bench.channel().set_frequency(ppm, 0);
  bench.channel().set_jitter(0.2, 2e6);
  bench.channel().set_snr(26.0);
  if (!link_up(bench, 80000)) return;
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  if (args.variant == "counted") bench.set_strict(false);
  bench.channel().set_snr(snr);
  bench.run(2000);

  int64_t symbols = args.beats ? args.beats * cfg.p : 10000000;
  int64_t beats = symbols / cfg.p;
  const int centre_beats = 2000;
  int64_t errors0 = bench.symbol_errors(), checked0 = bench.symbols_checked();
  std::vector<int64_t> erased0(cfg.lanes);
  for (int l = 0; l < cfg.lanes; ++l) erased0[l] = bench.erased_beats(l);

  // Phase error against the lane's own circular mean over the first beats.
  // The error is also unwrapped from beat to beat, so a whole-UI slip, which
  // the wrapped error hides, shows as a departure of half a UI or more.
  const double two_pi = 2 * 3.141592653589793;
  std::vector<double> centre(phys, 0.0), cos_sum(phys, 0.0), sin_sum(phys, 0.0);
  std::vector<double> sum(phys, 0.0), sum2(phys, 0.0), last(phys, 0.0), unwrapped(phys, 0.0);
  std::vector<int64_t> count(phys, 0), slips(phys, 0), far(phys, 0);
  for (int64_t b = 0; b < beats + centre_beats; ++b) {
    bench.step();
    for (int p = 0; p < phys; ++p) {
      double u = bench.channel().sampling_position(p, bench.cycle(), double(bench.pi_phase(p)), 0);
      if (b < centre_beats) {
        cos_sum[p] += std::cos(two_pi * u);
        sin_sum[p] += std::sin(two_pi * u);
        if (b == centre_beats - 1) centre[p] = std::atan2(sin_sum[p], cos_sum[p]) / two_pi;
        continue;
      }
      double e = u - centre[p];
      e -= std::round(e);
      if (count[p] == 0) {
        unwrapped[p] = e;
      } else {
        double d = e - last[p];
        unwrapped[p] += d - std::round(d);
      }
      last[p] = e;
      if (std::fabs(unwrapped[p]) >= 0.5) {
        ++slips[p];
        bench.note("lane %d slipped: phase error %+.3f UI from its centre", p, unwrapped[p]);
        unwrapped[p] -= std::round(unwrapped[p]);
      }
      if (std::fabs(e) > 0.45) ++far[p];
      sum[p] += e;
      sum2[p] += e * e;
      ++count[p];
    }
  }

  double worst = 0.0;
  int worst_lane = -1;
  int64_t all_slips = 0;
  for (int p = 0; p < phys; ++p) {
    double mean = count[p] ? sum[p] / double(count[p]) : 0.0;
    double rms = count[p] ? std::sqrt(std::max(0.0, sum2[p] / double(count[p]) - mean * mean)) : 0.0;
    bool mapped = mapped_logical(map, cfg.lanes, p) >= 0;
    std::printf("lane %d%s: RMS phase error %.4f UI, mean offset %+.4f UI, %lld slips, %lld beats beyond 0.45 UI\n", p,
                mapped ? "" : " (not mapped)", rms, mean, (long long)slips[p], (long long)far[p]);
    all_slips += slips[p];
    if (!mapped) continue;
    if (rms > worst) {
      worst = rms;
      worst_lane = p;
    }
    if (rms >= 0.02) bench.fail("lane %d: RMS phase error %.4f UI at %.2f dB", p, rms, snr);
    if (slips[p]) bench.fail("lane %d: %lld slips at %.2f dB", p, (long long)slips[p], snr);
    if (far[p]) bench.fail("lane %d: %lld beats with a phase error beyond 0.45 UI", p, (long long)far[p]);
  }
  int64_t checked = bench.symbols_checked() - checked0;
  int64_t wrong = bench.symbol_errors() - errors0;
  std::string erased;
  for (int l = 0; l < cfg.lanes; ++l) erased += " " + std::to_string(bench.erased_beats(l) - erased0[l]);
  std::printf("jitter tracking at %.2f dB, %+.0f ppm, 0.2 UIpp at 2 MHz: worst RMS phase error %.4f UI (lane %d) "
              "over %lld symbols per lane (target 0.02), %lld slips\n",
              snr, ppm, worst, worst_lane, (long long)symbols, (long long)all_slips);
  std::printf("scoreboard at %.2f dB: %lld of %lld payload symbols wrong (SER %.3g), erased beats per lane:%s, %s mode, "
              "%d check failures\n",
              snr, (long long)wrong, (long long)checked, double(wrong) / double(std::max<int64_t>(1, checked)),
              erased.c_str(), args.variant == "counted" ? "counted" : "strict", bench.errors());
}

// Frequency step while the CDR master loses its signal, at a low SNR. The
// link comes up at 26 dB and drops to the test's SNR before the step, and the
// scoreboard counts symbol errors, so only a word with more than a quarter of
// its symbols wrong fails. The surviving lanes must not be erased.
template <class Dut>
void test_master_fail_step_snr(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  bench.channel().set_snr(26.0);
  if (!link_up(bench, 30000)) return;
  bench.set_strict(false);
  bench.channel().set_snr(args.snr_db);

  // Every lane's sampling error against the partner's grid, unwrapped, and the
  // first beat in which another lane than the failed master holds the role
  const int phys = cfg.phys();
  std::vector<std::vector<double>> error(phys);
  std::vector<int64_t> error_cycle;
  int64_t handoff = -1, watch_from = -1;
  int lane = -1;
  ScopedMonitor<Dut> monitor(bench, [&] {
    error_cycle.push_back(bench.cycle());
    for (int p = 0; p < phys; ++p) {
      double wrapped = phase_error(bench, p);
      if (error[p].empty()) {
        error[p].push_back(wrapped);
      } else {
        double change = wrapped - error[p].back();
        error[p].push_back(error[p].back() + change - std::round(change));
      }
      if (watch_from >= 0 && handoff < 0 && p != lane && bench.status(p).master) handoff = bench.cycle();
    }
  });

  bench.run(2000);
  uint32_t master = bench.read(reg::MASTER_STATUS);
  if (!(master & 0x10)) {
    bench.fail("no CDR master elected with the link up (MASTER_STATUS 0x%08X)", master);
    return;
  }
  lane = int(master & 0xF);
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  int failed_logical = mapped_logical(map, cfg.lanes, lane);

  // The spare can hold the master role, and its loss would touch no payload
  if (failed_logical < 0) {
    lane = move_master_off_spare(bench, lane, map);
    if (lane < 0) return;
    failed_logical = 0;
  }
  int64_t errors0 = bench.symbol_errors(), checked0 = bench.symbols_checked();
  std::vector<int64_t> erased0(cfg.lanes);
  for (int l = 0; l < cfg.lanes; ++l) erased0[l] = bench.erased_beats(l);

  int64_t now = bench.cycle();
  watch_from = now;
  uint32_t next = fail_master_during_step(bench, lane, args.ppm + 100.0, map);
  bench.run(3 * cfg.marker_period);

  // Each surviving lane's largest move from its mean over the 256 beats before
  // the step (which starts 20 beats from now), within those beats and within
  // the 512 beats from the step
  const int64_t step_at = now + 20;
  std::string moves;
  for (int p = 0; p < phys; ++p) {
    if (p == lane) continue;
    double mean = 0.0;
    int count = 0;
    for (size_t i = 0; i < error_cycle.size(); ++i)
      if (error_cycle[i] >= step_at - 256 && error_cycle[i] < step_at) mean += error[p][i], ++count;
    mean /= std::max(1, count);
    double before = 0.0, after = 0.0;
    for (size_t i = 0; i < error_cycle.size(); ++i) {
      double move = std::fabs(error[p][i] - mean);
      if (error_cycle[i] >= step_at - 256 && error_cycle[i] < step_at) before = std::max(before, move);
      if (error_cycle[i] >= step_at && error_cycle[i] < step_at + 512) after = std::max(after, move);
    }
    char text[64];
    std::snprintf(text, sizeof text, " %d:%.3f/%.3f", p, before, after);
    moves += text;
  }
  std::printf("sampling phase of each surviving lane against its mean before the step, largest move in the 256 beats "
              "before it / in the 512 beats from it (UI):%s; master handed over %lld beats after the step\n",
              moves.c_str(), (long long)(handoff < 0 ? -1 : handoff - step_at));

  int64_t checked = bench.symbols_checked() - checked0;
  int64_t wrong = bench.symbol_errors() - errors0;
  for (int l = 0; l < cfg.lanes; ++l) {
    if (l == failed_logical) continue;
    int64_t erased = bench.erased_beats(l) - erased0[l];
    if (erased) bench.fail("surviving lane %d erased for %lld beats through the step and the handoff", l,
                           (long long)erased);
  }
  std::printf("master lane %d (logical %d) failed during a %+.0f ppm step at %.2f dB: master now 0x%08X, %lld of %lld "
              "payload symbols wrong (SER %.3g) over %lld beats, %d check failures\n",
              lane, failed_logical, 100.0, args.snr_db, next, (long long)wrong, (long long)checked,
              double(wrong) / double(std::max<int64_t>(1, checked)), (long long)(bench.cycle() - now), bench.errors());
}

// Cold lock and seeded lock times. The channel has no step or walk, so no
// lane may show PHASE_ALARM at any time. For each alarm the note gives how
// far the lane's own sampling phase moved against the partner's symbol grid
// over its last two markers, which tells a lane that walked on a wrong trial
// from one whose reference moved.
template <class Dut>
void test_lock_time(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  const int phys = cfg.phys();
  bench.channel().set_frequency(200.0, 0);
  reset_with_access(bench);

  // Per lane: unwrapped sampling error against the partner's grid, and its
  // widest excursion since the last marker the lane sampled and in the
  // interval before that
  std::vector<double> error(phys, 0.0), at_marker(phys, 0.0), widest(phys, 0.0), widest_before(phys, 0.0);
  std::vector<int64_t> marker_seen(phys, -1);
  std::vector<bool> started(phys, false);
  int64_t all_locked = -1;
  ScopedMonitor<Dut> monitor(bench, [&] {
    bool every = true;
    for (int p = 0; p < phys; ++p) {
      double u = bench.channel().sampling_position(p, bench.cycle(), double(bench.pi_phase(p)), 0);
      double wrapped = u - std::round(u);
      if (!started[p]) {
        error[p] = wrapped;
        started[p] = true;
      } else {
        double previous = error[p] - std::round(error[p]);
        double change = wrapped - previous;
        change -= std::round(change);
        error[p] += change;
      }
      int64_t beat = int64_t(std::floor(u / cfg.p));
      if (beat != marker_seen[p] && bench.partner().is_marker(beat)) {
        marker_seen[p] = beat;
        at_marker[p] = error[p];
        widest_before[p] = widest[p];
        widest[p] = 0.0;
      }
      widest[p] = std::max(widest[p], std::fabs(error[p] - at_marker[p]));
      if (p < cfg.lanes && !bench.status(p).cdr_lock) every = false;
    }
    if (every && all_locked < 0) all_locked = bench.cycle();
  });

  // LANE_STATUS.PHASE_ALARM is held until the lane's marker lock rises again,
  // at least one marker period, so a poll every 256 beats sees every alarm
  int alarms = 0, steady = 0;
  std::vector<bool> alarm_up(phys, false);
  auto poll_alarms = [&] {
    for (int p = 0; p < phys; ++p) {
      bool up = (bench.read(reg::lane(p, reg::LANE_STATUS)) & reg::ST_PHASE_ALARM) != 0;
      if (up && !alarm_up[p]) {
        ++alarms;
        double moved = 64.0 * std::max(widest[p], widest_before[p]);
        steady += moved < 16.0;
        bench.fail("lane %d shows PHASE_ALARM, its sampling phase having moved up to %.1f codes against the "
                   "partner over its last two markers",
                   p, moved);
      }
      alarm_up[p] = up;
    }
  };
  auto run_polled = [&](const std::function<bool()>& done, int64_t max_beats) {
    int64_t begin = bench.cycle();
    while (!done() && bench.cycle() - begin < max_beats) {
      bench.step();
      if ((bench.cycle() - begin) % 256 == 0) poll_alarms();
    }
    return done();
  };

  bench.bring_up();
  int64_t start = bench.cycle();
  bool cold = run_polled([&] { return all_locked >= 0; }, 60000);
  int64_t cold_beats = (cold ? all_locked : bench.cycle()) - start;
  std::printf("cold lock: %lld beats to CDR lock on every lane (target 30000)\n", (long long)cold_beats);
  if (!cold || cold_beats > 30000) bench.fail("cold lock took %lld beats", (long long)cold_beats);
  int64_t until = bench.cycle() + 5000;
  run_polled([&] { return bench.cycle() >= until; }, 6000);
  if (!(bench.read(reg::MASTER_STATUS) & 0x20)) bench.fail("F not valid after cold lock");

  // Seeded: soft reset one lane while F is valid
  int lane = 0;
  bench.write(reg::lane(lane, reg::LANE_CTRL), 0x3F);
  bench.set_must_erase(0, true);
  bench.run(100);
  bench.write(reg::lane(lane, reg::LANE_CTRL), 0x3E);
  bench.set_must_erase(0, false);
  start = bench.cycle();
  bool seeded = bench.wait_until([&] { return bench.status(lane).cdr_lock; }, 20000);
  int64_t seeded_beats = bench.cycle() - start;
  std::printf("seeded lock: %lld beats to CDR lock (target 3000)\n", (long long)seeded_beats);
  if (!seeded || seeded_beats > 3000) bench.fail("seeded lock took %lld beats", (long long)seeded_beats);
  until = bench.cycle() + int64_t(cfg.marker_period);
  run_polled([&] { return bench.cycle() >= until; }, 2 * int64_t(cfg.marker_period));
  std::printf("phase alarms: %d (%d on lanes that stayed within 16 codes of the partner's grid)\n", alarms,
              steady);
}

// Model self-check: marker format, MLSE against theory, floating-point link
template <class Dut>
void test_model(Bench<Dut>& bench, const TestArgs& args) {
  std::string log;
  if (!check_marker_format(log)) bench.fail("marker format self-check");
  std::printf("%s", log.c_str());
  double snr = snr_for_ser_theory(0.6, 1e-4);
  double ser = mlse_ser(0.6, snr, 2000000, args.seed);
  double snr_at = snr_for_ser_theory(0.6, ser);
  std::printf("MLSE 1+0.6D: theory SER 1e-4 at %.3f dB, simulated SER there %.3g, theory reaches it at %.3f dB, "
              "difference %.3f dB (tolerance 0.2)\n",
              snr, ser, snr_at, snr_at - snr);
  if (std::fabs(snr_at - snr) > 0.2) bench.fail("MLSE and theory differ by %.3f dB", snr_at - snr);
  ChannelConfig channel;
  channel.snr_db = 26.0;
  FloatLinkResult r = float_link_ser(channel, 160, 4000, 2000, args.seed);
  std::printf("floating-point link at 26 dB: SER %.3g over %lld symbols\n", r.ser, (long long)r.symbols);
  if (r.errors != 0 || r.symbols == 0) bench.fail("floating-point link has errors at 26 dB");
}

// Software bank load of one lane: the model's taps through the shadow
template <class Dut>
bool load_bank(Bench<Dut>& bench, int phys) {
  const BuildConfig& cfg = bench.cfg();
  std::vector<double> taps = mmse_taps(ChannelConfig{}, cfg.taps, cfg.pre, 0.6);
  const uint16_t bank_ctrl = reg::lane(phys, reg::BANK_CTRL);
  bench.write(bank_ctrl, 1);
  for (int j = 0; j < cfg.taps; ++j)
    if (j != cfg.pre)
      bench.write(reg::lane(phys, uint16_t(reg::SHADOW_TAP + 4 * j)), uint32_t(std::lround(taps[j] * 64.0)) & 0xFF);
  bench.write(bank_ctrl, 3);
  bool done = bench.wait_until([&] { return !(bench.read(bank_ctrl) & (1u << 9)); }, 400);
  bench.write(bank_ctrl, 0);
  if (!done) bench.fail("bank commit of lane %d still pending after 400 beats", phys);
  return done;
}

template <class Dut>
int unmapped_lane(Bench<Dut>& bench, uint32_t map) {
  const BuildConfig& cfg = bench.cfg();
  for (int p = 0; p < cfg.phys(); ++p)
    if (mapped_logical(map, cfg.lanes, p) < 0) return p;
  return -1;
}

// A mapped lane dead from reset: no signal, or signal without clock lock
template <class Dut>
void test_dead_lane(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  int dead = cfg.lanes - 1, spare = cfg.lanes;
  LaneFault& fault = bench.channel().fault(dead);
  fault.loss_from = 0;
  bool noise = args.variant == "no_lock";
  if (noise) {
    // Signal detect stays high over noise at about the level of a signal
    fault.detect_delay = 1 << 30;
    fault.noise_scale = 15.0;
  }
  bench.link_manager().set_policy(LinkManager::Policy::accept, 40);
  const uint32_t timeout = 5000;
  reset_with_access(bench);
  int64_t start = bench.cycle();
  bench.write(reg::ACQ_TIMEOUT, timeout);
  bench.write(reg::IRQ_ENABLE, 0x7FFF);
  bench.bring_up();
  bench.write(reg::CTRL, 0x7);
  bool failed = bench.wait_until([&] { return bench.status(dead).failed; }, timeout + 5000);
  std::printf("lane %d dead from reset (%s): failed on lm_status %s %lld beats after reset (ACQ_TIMEOUT %u)\n", dead,
              noise ? "signal, no clock lock" : "no signal", failed ? "" : "not within", (long long)(bench.cycle() - start),
              timeout);
  if (!failed) {
    bench.fail("lane %d dead from reset never declared failed", dead);
    return;
  }
  if (noise) {
    uint32_t status = bench.read(reg::lane(dead, reg::LANE_STATUS));
    if (!(status & reg::ST_ACQ_TIMEOUT)) bench.fail("LANE_STATUS 0x%08X: acquisition timeout not set", status);
    if (status & reg::ST_CDR) bench.fail("LANE_STATUS 0x%08X: CDR lock on noise", status);
  }
  if (!bench.wait_until([&] { return !bench.link_manager().requests().empty(); }, 20000)) {
    bench.fail("no remap request for the dead lane");
    return;
  }
  RemapRequest req = bench.link_manager().requests().front();
  if (req.logical != dead || req.failed != dead || req.spare != spare)
    bench.fail("request (%d, %d, %d), expected (%d, %d, %d)", req.logical, req.failed, req.spare, dead, dead, spare);
  if (!bench.wait_all_clean(200, 30000)) bench.fail("dead lane %d not repaired", dead);
  std::printf("dead lane repaired, every lane clean %lld beats after reset\n", (long long)(bench.cycle() - start));
}

// A soft reset of a failed lane while its repair is outstanding
template <class Dut>
void test_soft_reset_failed(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  LinkManager& lm = bench.link_manager();
  lm.set_policy(LinkManager::Policy::accept, 3000);
  bench.write(reg::CTRL, 0x7);
  int lane = 0, spare = cfg.lanes;
  bench.channel().fault(lane).loss_from = bench.cycle() + 20;
  bench.channel().fault(lane).detect_delay = 100;
  if (!bench.wait_until([&] { return !lm.requests().empty(); }, 20000)) {
    bench.fail("no remap request after lane %d lost its signal", lane);
    return;
  }
  // The failed lane must stay failed until the repair ends, which is when
  // the logical lane first leaves clean from the spare
  bool watching = true, reported = false;
  bench.set_monitor([&] {
    if (!watching) return;
    if (bench.clean_streak(lane) > 0) {
      watching = false;
      return;
    }
    if (!bench.status(lane).failed && !reported) {
      bench.fail("lane %d not failed on lm_status while its repair is outstanding", lane);
      reported = true;
    }
  });
  bench.run(300);
  bench.write(reg::lane(lane, reg::LANE_CTRL), 0x3F);
  bench.set_must_erase(lane, true);
  // The signal returns during the reset, so the lane can relock with its own ID
  bench.channel().fault(lane).loss_to = bench.cycle();
  bench.run(100);
  bench.write(reg::lane(lane, reg::LANE_CTRL), 0x3E);
  bench.set_must_erase(lane, false);
  if (!bench.wait_all_clean(200, 30000)) bench.fail("repair of lane %d did not complete after its soft reset", lane);
  bench.set_monitor(nullptr);
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  if (int(map & 0xF) != spare) bench.fail("MAP_ACTIVE 0x%08X: logical 0 not on the spare", map);
  if (lm.requests().size() != 1) bench.fail("%zu requests, expected 1", lm.requests().size());
}

// REPAIR_EN cleared while a repair is outstanding, then set again
template <class Dut>
void test_repair_en_clear(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  LinkManager& lm = bench.link_manager();
  lm.set_policy(LinkManager::Policy::accept, 3000);
  bench.write(reg::CTRL, 0x7);
  bench.write(reg::IRQ_STATUS, 0x7FFF);
  bench.channel().fault(0).loss_from = bench.cycle() + 20;
  bench.channel().fault(0).detect_delay = 100;
  if (!bench.wait_until([&] { return !lm.requests().empty(); }, 20000)) {
    bench.fail("no remap request after lane 0 lost its signal");
    return;
  }
  bench.run(500);
  bench.write(reg::CTRL, 0x5);
  bench.run(100);
  uint32_t repair = bench.read(reg::REPAIR_STATUS);
  if (repair & 1) bench.fail("REPAIR_STATUS 0x%08X: repair still outstanding 100 beats after REPAIR_EN was cleared", repair);
  // The link manager's accept still arrives and the partner moves lane 0
  bench.run(4000);
  if (lm.requests().size() != 1) bench.fail("%zu requests with REPAIR_EN clear", lm.requests().size());
  for (int l = 1; l < cfg.lanes; ++l)
    if (bench.clean_streak(l) < 4000) bench.fail("lane %d disturbed", l);
  bench.write(reg::REPAIR_RELEASE, 1);
  bench.write(reg::CTRL, 0x7);
  if (!bench.wait_all_clean(200, 40000)) bench.fail("lane 0 not repaired once REPAIR_EN was set again");
}

// A refused request is raised again only after REPAIR_HOLDOFF beats
template <class Dut>
void test_repair_holdoff(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  LinkManager& lm = bench.link_manager();
  lm.set_policy(LinkManager::Policy::refuse, 30);
  const int64_t holdoff = 2000;
  bench.write(reg::REPAIR_HOLDOFF, uint32_t(holdoff));
  bench.write(reg::CTRL, 0x7);
  bench.channel().fault(0).loss_from = bench.cycle() + 20;
  bench.channel().fault(0).detect_delay = 100;
  if (!bench.wait_until([&] { return bench.request_cycles().size() >= 4; }, 20000))
    bench.fail("%zu requests within 20,000 beats of refusals", bench.request_cycles().size());
  const auto& requests = bench.request_cycles();
  const auto& refusals = bench.refusals_taken();
  std::string gaps;
  for (size_t i = 0; i < refusals.size(); ++i) {
    int64_t next = -1;
    for (int64_t r : requests)
      if (r > refusals[i]) {
        next = r;
        break;
      }
    if (next < 0) continue;
    int64_t gap = next - refusals[i];
    gaps += " " + std::to_string(gap);
    if (gap < holdoff) bench.fail("request raised %lld beats after a refusal, REPAIR_HOLDOFF %lld", (long long)gap,
                                  (long long)holdoff);
    if (gap > holdoff + 1000) bench.fail("request raised %lld beats after a refusal, expected soon after %lld", (long long)gap,
                                         (long long)holdoff);
  }
  std::printf("beats from each refusal to the next request (REPAIR_HOLDOFF %lld):%s\n", (long long)holdoff, gaps.c_str());
  bench.write(reg::CTRL, 0x5);
  for (int l = 1; l < cfg.lanes; ++l)
    if (bench.clean_streak(l) < 4000) bench.fail("lane %d disturbed", l);
}

// A few header symbols of one marker flipped on one locked lane
template <class Dut>
void test_damaged_marker(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  int lane = cfg.lanes - 1;
  int64_t marker = bench.partner().marker_at_or_before(bench.cycle()) + cfg.marker_period;
  if (marker - bench.cycle() < 500) marker += cfg.marker_period;
  // One symbol each in the sync word, the sequence count and the CRC
  bench.partner().damage_marker(lane, marker, {5, 18, 27});
  uint32_t align_before = bench.read(reg::lane(lane, reg::CNT_ALIGN_ERR));
  bench.write(reg::IRQ_STATUS, 0x7FFF);
  int64_t erased_before = bench.erased_beats(lane);
  bool reported = false;
  bench.set_monitor([&] {
    if (!bench.status(lane).aligned && !reported) {
      bench.fail("lane %d left alignment after one damaged marker", lane);
      reported = true;
    }
  });
  while (bench.cycle() < marker + 2 * cfg.marker_period) bench.step();
  bench.set_monitor(nullptr);
  uint32_t align = bench.read(reg::lane(lane, reg::CNT_ALIGN_ERR));
  uint32_t irq = bench.read(reg::IRQ_STATUS);
  uint32_t bad = bench.read(reg::lane(lane, reg::CNT_BAD_MARKER));
  std::printf("damaged marker at beat %lld on lane %d: CNT_BAD_MARKER %u, CNT_ALIGN_ERR %u (was %u), %lld beats erased\n",
              (long long)marker, lane, bad, align, align_before, (long long)(bench.erased_beats(lane) - erased_before));
  if (align != align_before) bench.fail("CNT_ALIGN_ERR of lane %d moved from %u to %u", lane, align_before, align);
  if (irq & (1u << 8)) bench.fail("IRQ_STATUS 0x%08X reports an alignment drop", irq);
  if (bench.clean_streak(lane) < cfg.marker_period) bench.fail("lane %d not clean after the damaged marker", lane);
}

// Lanes out of tracking (soft reset, clock recovery off, no signal) hold
// their place against the common phase at a frequency offset
template <class Dut>
void test_idle_hold(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  double ppm = args.ppm != 0.0 ? args.ppm : 200.0;
  bench.channel().set_frequency(ppm, 0);
  if (!link_up(bench, 80000)) return;
  int spare = cfg.lanes;
  int64_t span = args.beats ? args.beats : 20000;
  bench.write(reg::lane(spare, reg::LANE_CTRL), 0x3F);
  bench.run(span);
  bench.write(reg::lane(spare, reg::LANE_CTRL), 0x3E);
  bench.run(3000);
  bench.write(reg::lane(spare, reg::LANE_CTRL), 0x3A);
  bench.run(span);
  bench.write(reg::lane(spare, reg::LANE_CTRL), 0x3E);
  bench.run(3000);
  bench.channel().fault(spare).loss_from = bench.cycle();
  bench.run(span);
  for (int l = 0; l < cfg.lanes; ++l)
    if (bench.clean_streak(l) < span) bench.fail("lane %d disturbed while the spare was idle", l);
  std::printf("idle spare at %+.0f ppm: worst drift %lld codes from where it stopped tracking\n", ppm,
              (long long)bench.hold_worst());
}

// Lanes that join at the edges of the deskew window, DMIN and DESKEW_DEPTH - 1
template <class Dut>
void test_window_edges(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const int w = cfg.window_half();
  int edge = cfg.lanes - 1;
  bool depth = args.variant == "depth";
  // Lane 0 forms the group alone, at delay W + DMIN. The edge lane is W
  // beats later (delay DMIN) or DESKEW_DEPTH - 1 - W - DMIN beats earlier.
  int early = cfg.deskew_depth - 1 - w - cfg.dmin;
  for (int p = 0; p < cfg.phys(); ++p) bench.channel().set_skew(p, cfg.p / 2 + (depth ? early * cfg.p : 0), 0.3);
  bench.channel().set_skew(edge, cfg.p / 2 + (depth ? 0 : w * cfg.p), 0.3);
  reset_with_access(bench);
  for (int p = 1; p < cfg.lanes; ++p) {
    bench.write(reg::lane(p, reg::LANE_CTRL), 0x3F);
    bench.set_must_erase(p, true);
  }
  bench.bring_up();
  if (!bench.wait_until([&] { return bench.clean_streak(0) >= 200; }, 60000)) {
    bench.fail("lane 0 did not form the group alone");
    return;
  }
  for (int p = 1; p < cfg.lanes; ++p) {
    bench.write(reg::lane(p, reg::LANE_CTRL), 0x3E);
    bench.set_must_erase(p, false);
  }
  if (!bench.wait_all_clean(500, 40000)) bench.fail("lane %d did not join at the window edge", edge);
  uint32_t d0 = bench.read(reg::lane(0, reg::DESKEW)) & 0xFF;
  uint32_t de = bench.read(reg::lane(edge, reg::DESKEW)) & 0xFF;
  uint32_t want = depth ? uint32_t(cfg.deskew_depth - 1) : uint32_t(cfg.dmin);
  std::printf("window edge: lane 0 DESKEW %u (expected %d), lane %d DESKEW %u (expected %u)\n", d0, w + cfg.dmin, edge, de,
              want);
  if (d0 != uint32_t(w + cfg.dmin)) bench.fail("lane 0 DESKEW %u, expected W + DMIN = %d", d0, w + cfg.dmin);
  if (de != want) bench.fail("lane %d DESKEW %u, expected %u", edge, de, want);
}

// Randomized reconfiguration events under traffic: repairs, planned
// switches, software bank loads, master handoffs and lane count changes
template <class Dut>
void test_reconfig(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 80000)) return;
  LinkManager& lm = bench.link_manager();
  lm.set_policy(LinkManager::Policy::accept, 40);
  bench.write(reg::CTRL, 0x7);
  bench.write(reg::IRQ_ENABLE, 0x7FFF);

  // The event mix has its own generator, so it depends only on the seed
  std::mt19937_64 draw(args.seed * 0x9E3779B97F4A7C15ull + 11);
  auto pick = [&](int n) { return int(draw() % uint64_t(n)); };
  const char* names[] = {"repair", "planned switch", "bank load", "master handoff", "lane count"};
  const int weights[] = {40, 15, 20, 10, 15};
  int done[5] = {0, 0, 0, 0, 0};
  int count = cfg.lanes;
  int64_t worst = 0;
  int recovering = -1;  // physical lane lost in the last repair

  // The lane lost in the last repair comes back as an idle spare
  auto recover = [&] {
    if (recovering < 0) return;
    bench.channel().fault(recovering).loss_to = bench.cycle();
    bench.partner().send(recovering, -1, bench.cycle() + 8);
    recovering = -1;
  };
  auto spare_locked = [&](int spare) {
    return bench.wait_until([&] { return bench.status(spare).cdr_lock && !bench.status(spare).failed; }, 20000);
  };

  int events = args.events ? args.events : 200;
  for (int e = 0; e < events; ++e) {
    int roll = pick(100), kind = 0;
    for (int acc = weights[0]; roll >= acc; acc += weights[++kind]) {
    }
    if (kind == 3 && cfg.lanes < 2) kind = 2;
    uint32_t map = bench.read(reg::MAP_ACTIVE);
    int spare = unmapped_lane(bench, map);
    int logical = pick(count);
    int phys = mapped_phys(map, logical);
    // Half the repairs start while the spare is still acquiring
    if (kind != 0 || pick(2)) recover();
    ++done[kind];

    if (kind == 0) {
      LaneFault& fault = bench.channel().fault(phys);
      fault = LaneFault{};
      fault.loss_from = bench.cycle() + 20;
      fault.detect_delay = pick(300);
      int64_t failed_at = bench.cycle() + 20;
      size_t before = lm.requests().size();
      bench.run(40);
      recover();
      if (!bench.wait_until([&] { return lm.requests().size() > before; }, 30000)) {
        bench.fail("event %d: no request for logical %d on physical %d", e, logical, phys);
        break;
      }
      RemapRequest req = lm.requests().back();
      if (req.logical != logical || req.failed != phys || req.spare != spare)
        bench.fail("event %d: request (%d, %d, %d), expected (%d, %d, %d)", e, req.logical, req.failed, req.spare, logical,
                   phys, spare);
      bool ok = bench.wait_all_clean(200, 30000);
      // Timed from the spare's CDR lock as lm_status shows it, or from the
      // failure when the spare was locked already
      int64_t from = std::max(failed_at, bench.lock_rise(spare));
      int64_t took = bench.cycle() - from;
      worst = std::max(worst, took);
      bench.note("event %d: repair of logical %d from physical %d onto %d, %lld beats from %s", e, logical, phys, spare,
                 (long long)took, from == failed_at ? "the failure" : "the spare's lock");
      if (!ok) {
        bench.fail("event %d: logical %d not restored", e, logical);
        break;
      }
      recovering = phys;
    } else if (kind == 1) {
      if (!spare_locked(spare)) {
        bench.fail("event %d: spare %d never CDR-locked", e, spare);
        break;
      }
      // Software maps the spare only on a lock taken after the partner's
      // change, so the wait starts after the next marker
      int64_t change = bench.cycle() + 8;
      bench.partner().send(spare, logical, change);
      int64_t fresh = bench.partner().marker_at_or_before(change) + cfg.marker_period + 400;
      while (bench.cycle() < fresh) bench.step();
      bool ready = bench.wait_until(
          [&] {
            LaneStatus s = bench.status(spare);
            return s.aligned && s.marker_id == logical;
          },
          30000);
      if (!ready) {
        bench.fail("event %d: spare %d never aligned with ID %d", e, spare, logical);
        break;
      }
      int64_t erased = bench.erased_beats(logical);
      uint32_t next = (map & ~(0xFu << (4 * logical))) | uint32_t(spare) << (4 * logical);
      bench.write(reg::MAP_SHADOW, next);
      bench.write(reg::COMMIT, 1);
      bench.run(8);
      uint32_t result = (bench.read(reg::LANES_ACTIVE) >> 16) & 7;
      if (result) bench.fail("event %d: planned switch of logical %d rejected with RESULT %u", e, logical, result);
      bench.partner().send(phys, -1, bench.cycle() + 8);
      bench.run(3000);
      if (bench.erased_beats(logical) != erased)
        bench.fail("event %d: planned switch of logical %d onto %d erased %lld beats", e, logical, spare,
                   (long long)(bench.erased_beats(logical) - erased));
      bench.note("event %d: planned switch of logical %d from physical %d onto %d", e, logical, phys, spare);
    } else if (kind == 2) {
      int lane = pick(cfg.phys());
      load_bank(bench, lane);
      bench.note("event %d: bank load on physical %d", e, lane);
    } else if (kind == 3) {
      uint32_t master = bench.read(reg::MASTER_STATUS);
      if (!(master & 0x10)) {
        bench.fail("event %d: no master (MASTER_STATUS 0x%08X)", e, master);
        break;
      }
      int old = int(master & 0xF);
      int preferred = (old + 1 + pick(cfg.phys() - 1)) % cfg.phys();
      bench.write(reg::FREQ_CTRL, 0x800u | uint32_t(preferred));
      int mapped_as = mapped_logical(map, count, old);
      bench.write(reg::lane(old, reg::LANE_CTRL), 0x3F);
      // The lane is held from the cycle after the write's ready, and its
      // first erased output beat is that of the cycle after that
      bench.run(1);
      if (mapped_as >= 0) bench.set_must_erase(mapped_as, true);
      bench.run(199);
      uint32_t next = bench.read(reg::MASTER_STATUS);
      // The master is elected among the healthy lanes only, which leaves out a
      // lane whose quality alarm is set, so no lane may be left to take over
      int healthy = 0;
      for (int p = 0; p < cfg.phys(); ++p) {
        uint32_t s = bench.read(reg::lane(p, reg::LANE_STATUS));
        if (p != old && (s & reg::ST_SD) && (s & reg::ST_CDR) && !(s & reg::ST_FAILED) && !(s & reg::ST_QUALITY_ALARM))
          ++healthy;
      }
      bench.write(reg::lane(old, reg::LANE_CTRL), 0x3E);
      if (mapped_as >= 0) bench.set_must_erase(mapped_as, false);
      bench.write(reg::FREQ_CTRL, 0x80F);
      if ((next & 0x10) && int(next & 0xF) == old)
        bench.fail("event %d: master %d kept in soft reset (0x%08X)", e, old, next);
      else if (!(next & 0x10) && healthy > 0)
        bench.fail("event %d: no master with %d healthy lanes (0x%08X)", e, healthy, next);
      else if (!(next & 0x10))
        bench.note("event %d: no healthy lane left to take over from master %d", e, old);
      bench.note("event %d: master handoff from physical %d to %d (preferred %d)", e, old, int(next & 0xF), preferred);
    } else {
      // Another count, or the same one in the one-lane build
      int next = cfg.lanes > 1 ? 1 + pick(cfg.lanes - 1) : 1;
      if (cfg.lanes > 1 && next >= count) ++next;
      bench.write(reg::MAP_SHADOW, map);
      bench.write(reg::LANES_SHADOW, uint32_t(next));
      bench.write(reg::COMMIT, 1);
      // A joining lane may leave from the beat the commit takes effect, a
      // leaving one must be erased within four cycles
      if (next > count) bench.set_active_count(next);
      bench.run(4);
      bench.set_active_count(next);
      bench.run(4);
      uint32_t lanes = bench.read(reg::LANES_ACTIVE);
      if (((lanes >> 16) & 7) || int(lanes & 0xF) != next)
        bench.fail("event %d: lane count %d gave LANES_ACTIVE 0x%08X", e, next, lanes);
      bench.note("event %d: lane count %d to %d", e, count, next);
      count = next;
    }
    if (!bench.wait_all_clean(200, 40000)) {
      bench.fail("event %d (%s): output not clean again", e, names[kind]);
      break;
    }
    bench.run(500 + pick(2500));
  }
  std::printf("events:");
  for (int k = 0; k < 5; ++k) std::printf(" %s %d", names[k], done[k]);
  std::printf("\nrepair time: worst %lld beats from the later of the failure and the spare's CDR lock to full output "
              "(target 10000)\n",
              (long long)worst);
  if (worst > 10000) bench.fail("a repair took %lld beats", (long long)worst);
}

}  // namespace ajr

#include "step_tests.h"
#include "pulse_tests.h"
#include "health_tests.h"
#include "handoff_tests.h"
#include "repair_tests.h"

namespace ajr {

template <class Dut>
int run_test(const BuildConfig& cfg, int argc, char** argv) {
  TestArgs args;
  args.name = plusarg(argc, argv, "test", "");
  args.seed = std::stoull(plusarg(argc, argv, "seed", "1"));
  args.beats = std::stoll(plusarg(argc, argv, "beats", "0"));
  args.snr_db = std::stod(plusarg(argc, argv, "snr", "26"));
  args.ppm = std::stod(plusarg(argc, argv, "ppm", "0"));
  args.events = std::stoi(plusarg(argc, argv, "events", "0"));
  args.variant = plusarg(argc, argv, "variant", "");

  BenchOptions options;
  options.seed = args.seed;
  options.snr_db = args.snr_db;
  options.ppm = args.ppm;
  options.watchdog = std::stoll(plusarg(argc, argv, "watchdog", "200000"));
  options.trace = std::stoll(plusarg(argc, argv, "trace", "0"));
  options.lane_ctrl = std::stol(plusarg(argc, argv, "lane_ctrl", "-1"), nullptr, 0);
  options.hold_codes = std::stoll(plusarg(argc, argv, "hold_codes", "2048"));

  using TestFn = void (*)(Bench<Dut>&, const TestArgs&);
  std::map<std::string, TestFn> tests = {
      {"model", test_model<Dut>},
      {"registers", test_registers<Dut>},
      {"traffic", test_traffic<Dut>},
      {"skew_64", test_skew_64<Dut>},
      {"reset_traffic", test_reset_traffic<Dut>},
      {"commit_reject", test_commit_reject<Dut>},
      {"planned_switch", test_planned_switch<Dut>},
      {"loss_of_signal", test_loss_of_signal<Dut>},
      {"phase_jump", test_phase_jump<Dut>},
      {"skew_drift", test_skew_drift<Dut>},
      {"phase_step", test_phase_step<Dut>},
      {"phase_clamp", test_phase_clamp<Dut>},
      {"relock", test_relock<Dut>},
      {"one_lane_left", test_one_lane_left<Dut>},
      {"master_fail_step", test_master_fail_step<Dut>},
      {"marker_on_swap", test_marker_on_swap<Dut>},
      {"marker_reads", test_marker_reads<Dut>},
      {"repair", test_repair<Dut>},
      {"repair_cases", test_repair_cases<Dut>},
      {"lane_count", test_lane_count<Dut>},
      {"duplicate_id", test_duplicate_id<Dut>},
      {"partner_restart", test_partner_restart<Dut>},
      {"dark_spare", test_dark_spare<Dut>},
      {"ser", test_ser<Dut>},
      {"jitter", test_jitter<Dut>},
      {"jitter_lanes", test_jitter_lanes<Dut>},
      {"master_fail_step_snr", test_master_fail_step_snr<Dut>},
      {"lock_time", test_lock_time<Dut>},
      {"dead_lane", test_dead_lane<Dut>},
      {"soft_reset_failed", test_soft_reset_failed<Dut>},
      {"repair_en_clear", test_repair_en_clear<Dut>},
      {"repair_holdoff", test_repair_holdoff<Dut>},
      {"damaged_marker", test_damaged_marker<Dut>},
      {"idle_hold", test_idle_hold<Dut>},
      {"window_edges", test_window_edges<Dut>},
      {"reconfig", test_reconfig<Dut>},
      {"step_sweep", test_step_sweep<Dut>},
      {"step_marker", test_step_marker<Dut>},
      {"step_swap", test_step_swap<Dut>},
      {"step_train", test_step_train<Dut>},
      {"pulse_soft_reset", test_pulse_soft_reset<Dut>},
      {"pulse_glitch", test_pulse_glitch<Dut>},
      {"pulse_marker", test_pulse_marker<Dut>},
      {"pulse_repeat", test_pulse_repeat<Dut>},
      {"pulse_random", test_pulse_random<Dut>},
      {"quality_limit", test_quality_limit<Dut>},
      {"quality_count", test_quality_count<Dut>},
      {"glitch_repair", test_glitch_repair<Dut>},
      {"threshold_writes", test_threshold_writes<Dut>},
      {"signal_detect", test_signal_detect<Dut>},
      {"quarter_step_aimed", test_quarter_step_aimed<Dut>},
      {"master_handoff", test_master_handoff<Dut>},
      {"phase_step_others", test_phase_step_others<Dut>},
      {"early_loss", test_early_loss<Dut>},
      {"join_at_takedown", test_join_at_takedown<Dut>},
  };
  auto it = tests.find(args.name);
  if (it == tests.end()) {
    std::printf("unknown test '%s'\nTEST FAILED\n", args.name.c_str());
    return 1;
  }
  Bench<Dut> bench(cfg, options, argc, argv);
  std::printf("test %s%s%s, seed %llu, build %d lanes, P %d, %d taps\n", args.name.c_str(),
              args.variant.empty() ? "" : " variant ", args.variant.c_str(), (unsigned long long)args.seed,
              cfg.lanes, cfg.p, cfg.taps);
  try {
    it->second(bench, args);
  } catch (const std::exception& e) {
    std::string text = std::string("stopped: ") + e.what();
    bench.fail_check(text, text.c_str());
  }
  // Lane and group state as software sees it, after a failure
  if (bench.errors() && args.name != "registers" && args.name != "model") {
    try {
      for (int p = 0; p < cfg.phys(); ++p) report_lane(bench, p);
      bench.note("at the end: MAP_ACTIVE 0x%08X LANES_ACTIVE 0x%08X GROUP_STATUS 0x%08X MASTER_STATUS 0x%08X "
                 "REPAIR_STATUS 0x%08X IRQ_STATUS 0x%08X",
                 bench.read(reg::MAP_ACTIVE), bench.read(reg::LANES_ACTIVE), bench.read(reg::GROUP_STATUS),
                 bench.read(reg::MASTER_STATUS), bench.read(reg::REPAIR_STATUS), bench.read(reg::IRQ_STATUS));
    } catch (const std::exception&) {
    }
  }
  return bench.finish(args.name.c_str());
}

}  // namespace ajr
