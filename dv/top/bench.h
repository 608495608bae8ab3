// Top-level bench: drives ajr_top from the model and checks every beat
#pragma once

#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "ajr_model.h"
#include "failures.h"
#include "verilated.h"

namespace ajr {

// Bit access on Verilator port types
template <typename T>
uint64_t get_bits(const T& value, int lsb, int width) {
  uint64_t v = uint64_t(value) >> lsb;
  return width >= 64 ? v : v & ((1ull << width) - 1);
}
template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    v |= uint64_t((value.data()[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return v;
}
template <typename T>
void set_bits(T& value, int lsb, int width, uint64_t bits) {
  uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  value = T((uint64_t(value) & ~mask) | ((bits << lsb) & mask));
}
template <std::size_t N>
void set_bits(VlWide<N>& value, int lsb, int width, uint64_t bits) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t m = 1u << (bit % 32);
    if ((bits >> i) & 1)
      value.data()[bit / 32] |= m;
    else
      value.data()[bit / 32] &= ~m;
  }
}

// Register map
namespace reg {
constexpr uint16_t ID = 0x000, BUILD = 0x004, CTRL = 0x008, MAP_SHADOW = 0x00C,
                   LANES_SHADOW = 0x010, COMMIT = 0x014, MAP_ACTIVE = 0x018,
                   LANES_ACTIVE = 0x01C, IRQ_STATUS = 0x020, IRQ_ENABLE = 0x024,
                   GROUP_STATUS = 0x028, FREQ_STATUS = 0x02C, FREQ_CTRL = 0x030,
                   MASTER_STATUS = 0x034, REPAIR_STATUS = 0x038, REPAIR_TIMEOUT = 0x03C,
                   RSP_DROPPED = 0x048, REPAIR_RELEASE = 0x04C, HEALTH_MSE = 0x040, HEALTH_CFG = 0x044, EYE_CTRL = 0x050,
                   EYE_WINDOW = 0x054, EYE_STATUS = 0x058, REPAIR_HOLDOFF = 0x05C, ACQ_TIMEOUT = 0x060, HEALTH_ENERGY = 0x064,
                   QUALITY_LIMIT = 0x068, EYE_BIN = 0x100;
constexpr uint16_t LANE_CTRL = 0x000, LANE_STATUS = 0x004, FE_OFFSET = 0x008, FE_TRIM = 0x00C,
                   AGC_CFG = 0x010, AGC_GAIN = 0x014, CDR_CFG = 0x018, CDR_STATUS = 0x01C,
                   BANK_CTRL = 0x024, SHADOW_ALPHA = 0x028, SHADOW_LEVELS = 0x02C,
                   ACTIVE_ALPHA = 0x030, ACTIVE_LEVELS = 0x034, ADAPT_CFG = 0x038,
                   SHADOW_TAP = 0x040, ACTIVE_TAP = 0x080, CNT_BAD_MARKER = 0x0C0,
                   CNT_CRC_ERR = 0x0C4, CNT_LOCK_LOSS = 0x0C8, CNT_ALIGN_ERR = 0x0CC,
                   CNT_ERASED = 0x0D0, CNT_REPAIRS = 0x0D4, CNT_CTRL = 0x0D8, MSE = 0x0E0,
                   DESKEW = 0x0E4, HUNT = 0x0E8;
inline uint16_t lane(int phys, uint16_t offset) { return uint16_t(0x1000 + 0x200 * phys + offset); }
// LANE_STATUS bits
constexpr uint32_t ST_SD = 1u << 0, ST_CDR = 1u << 1, ST_MARKER = 1u << 2, ST_ALIGNED = 1u << 3,
                   ST_FAILED = 1u << 4, ST_MASTER = 1u << 5, ST_GOOD = 1u << 6, ST_SKEW = 1u << 7,
                   ST_RESERVED = 1u << 8, ST_PHASE_ALARM = 1u << 16, ST_QUALITY_ALARM = 1u << 17,
                   ST_ACQ_TIMEOUT = 1u << 18, ST_QUALITY_TIMEOUT = 1u << 19;
inline int status_id(uint32_t status) { return int((status >> 12) & 0xF); }
}  // namespace reg

// Lane status on lm_status, from the most significant field down
struct LaneStatus {
  bool signal_detect, cdr_lock, marker_lock, aligned, failed, master;
  int marker_id;
};

struct BenchOptions {
  uint64_t seed = 1;
  int64_t watchdog = 200000;
  double snr_db = 26.0;
  double ppm = 0.0;
  bool random_phase = true;
  bool program_taps = true;
  bool strict = true;  // every unflagged symbol must be right
  int64_t hold_codes = 2048;  // drift allowed to a lane that is not tracking
  bool verbose = false;
  int64_t trace = 0;  // beats between register snapshots during bring-up, 0 for none
  long lane_ctrl = -1;  // LANE_CTRL written at bring-up, -1 keeps the reset value
};

template <class Dut>
class Bench {
 public:
  Bench(const BuildConfig& cfg, const BenchOptions& options, int argc, char** argv)
      : cfg_(cfg), options_(options), rng_(options.seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Dut>(context_.get());
    partner_ = std::make_unique<Partner>(cfg, options.seed, 100, uint8_t(options.seed * 37));
    ChannelConfig channel_cfg;
    channel_cfg.snr_db = options.snr_db;
    channel_ = std::make_unique<Channel>(channel_cfg, cfg, *partner_, options.seed * 7919 + 1);
    channel_->set_frequency(options.ppm, 0);
    phi_.assign(cfg.phys(), PhaseTracker{});
    if (options.random_phase)
      for (int p = 0; p < cfg.phys(); ++p) channel_->set_skew(p, 0, double(rng_() % 1000) / 1000.0);
    must_erase_.assign(cfg.lanes, false);
    must_erase_to_.assign(cfg.lanes, 0);
    wrong_allowed_.assign(cfg.lanes, -1);
    streak_.assign(cfg.lanes, 0);
    clean_.assign(cfg.lanes, 0);
    erased_.assign(cfg.lanes, 0);
    lane_errors_.assign(cfg.lanes, 0);
    adc_override_.assign(cfg.phys(), -1);
    detect_.assign(cfg.phys(), false);
    lane_ctrl_.assign(cfg.phys(), kLaneCtrlReset);
    hold_from_.assign(cfg.phys(), -1);
    hold_drift_.assign(cfg.phys(), 0);
    holding_.assign(cfg.phys(), false);
    lock_rise_.assign(cfg.phys(), -1);
    cdr_locked_.assign(cfg.phys(), false);
    for (const char* point : kCoverPoints) cover_[point] += 0;
    for (int p = 0; p < cfg.phys(); ++p) {
      cover_["marker read, lane " + std::to_string(p) + " aligned"] += 0;
      cover_["marker read, lane " + std::to_string(p) + " not aligned"] += 0;
    }
    active_count_ = cfg.lanes;
    samples_.resize(cfg.p);
    apb_idle();
    dut_->lm_req_ready = 0;
    dut_->lm_rsp_valid = 0;
    dut_->clk = 0;
    // A falling edge of rst_n before the first clock resets every flop at
    // once, so no assertion sees the random start state outside reset
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // Accessors
  Dut& dut() { return *dut_; }
  Partner& partner() { return *partner_; }
  Channel& channel() { return *channel_; }
  LinkManager& link_manager() { return link_manager_; }
  const BuildConfig& cfg() const { return cfg_; }
  std::mt19937_64& rng() { return rng_; }
  int64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  bool group_seen() const { return group_up_; }
  int64_t clean_streak(int logical) const { return streak_[logical]; }
  int64_t clean_beats(int logical) const { return clean_[logical]; }
  int64_t erased_beats(int logical) const { return erased_[logical]; }
  int64_t symbol_errors() const { return symbol_errors_; }
  int64_t lane_symbol_errors(int logical) const { return lane_errors_[logical]; }
  int64_t symbols_checked() const { return symbols_checked_; }
  int64_t marker_reads() const { return marker_reads_; }
  // Partner beat that the next valid output beat must carry
  int64_t next_output_beat() const { return next_beat_; }
  int64_t step_beats() const { return step_beats_; }
  void cover(const std::string& point) { ++cover_[point]; }
  void set_must_erase(int logical, bool erase) { must_erase_[logical] = erase; }
  // Required erasure that ends after the next `beats` output beats
  void end_must_erase(int logical, int beats) {
    must_erase_[logical] = false;
    must_erase_to_[logical] = cycle_ + beats;
  }
  // A slip without slicer errors may leave unflagged until the group's next
  // marker read, so wrong beats of this lane are only counted until then
  void set_active_count(int count) { active_count_ = count; }
  void set_strict(bool strict) { options_.strict = strict; }
  // Wrong symbols that one logical lane's unflagged word may carry, whatever
  // the scoreboard, or -1 for the scoreboard's own rule
  void set_wrong_allowed(int logical, int symbols) { wrong_allowed_[logical] = symbols; }
  bool strict() const { return options_.strict; }
  void allow_group_down(bool allow) { allow_group_down_ = allow; }
  // After a partner restart the group keeps its old read phase, with every
  // lane erased, until it is taken down, so the cadence follows that phase
  void allow_stale_phase(bool allow) { stale_phase_ok_ = allow; }
  // -1 follows the channel's signal detect
  void force_signal_detect(int phys, int value) { adc_override_[phys] = value; }
  // Called in every cycle out of reset, after the bench's own checks
  void set_monitor(std::function<void()> monitor) { monitor_ = std::move(monitor); }
  // Cycle of the latest rise of a lane's CDR lock on lm_status, -1 for none
  int64_t lock_rise(int phys) const { return lock_rise_[phys]; }
  // Cycles in which lm_req_valid rose, and in which a response was taken
  const std::vector<int64_t>& request_cycles() const { return request_cycles_; }
  const std::vector<int64_t>& refusals_taken() const { return refusals_; }
  int64_t hold_worst() const { return hold_worst_; }
  int64_t pi_phase(int phys) const { return phi_[phys].phase(); }
  int64_t trace_interval() const { return options_.trace; }
  int64_t ref_phase() const { return ref_phi_.phase(); }

  void fail(const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    fail_check(format, text);
  }
  // Failure counted under `check`, for text that was formatted elsewhere
  void fail_check(const std::string& check, const char* text) {
    errors_ = failures_.add(check);
    if (errors_ <= 20) std::printf("ERROR cycle %lld: %s\n", (long long)cycle_, text);
  }
  void note(const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("cycle %lld: %s\n", (long long)cycle_, text);
  }

  // One clock cycle
  void step() {
    if (cycle_ >= options_.watchdog) {
      if (!watchdog_fired_) fail("cycle watchdog of %lld beats expired", (long long)options_.watchdog);
      watchdog_fired_ = true;
      throw std::runtime_error("watchdog");
    }
    drive_adc();
    drive_link_manager();
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);

    observe();

    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    check_model();
    if (dut_->rst_n) {
      if (reset_window_ > 0) --reset_window_;
    }
  }

  void run(int64_t beats) {
    for (int64_t i = 0; i < beats; ++i) step();
  }

  bool wait_until(const std::function<bool()>& condition, int64_t max_beats) {
    for (int64_t i = 0; i < max_beats; ++i) {
      if (condition()) return true;
      step();
    }
    return condition();
  }

  void reset(int low_beats = 4) {
    lane_ctrl_.assign(cfg_.phys(), kLaneCtrlReset);
    dut_->rst_n = 0;
    reset_window_ = 2;
    run(low_beats);
    dut_->rst_n = 1;
  }
  void assert_reset() {
    lane_ctrl_.assign(cfg_.phys(), kLaneCtrlReset);
    dut_->rst_n = 0;
    reset_window_ = 2;
  }
  void release_reset() { dut_->rst_n = 1; }
  bool in_reset() const { return !dut_->rst_n || reset_window_ > 0; }

  // APB master with the one wait state checked
  struct ApbResult {
    uint32_t data = 0;
    bool error = false;
    int wait_states = 0;
  };

  ApbResult apb(bool write, uint16_t addr, uint32_t data = 0, uint8_t strobe = 0xF,
                bool check_wait = true) {
    ApbResult result;
    dut_->psel = 1;
    dut_->penable = 0;
    dut_->pwrite = write;
    dut_->paddr = addr;
    dut_->pwdata = write ? data : uint32_t(rng_());
    dut_->pstrb = write ? strobe : 0;
    dut_->pprot = uint8_t(rng_() & 7);
    apb_active_ = true;
    step();
    dut_->penable = 1;
    int access_cycles = 0;
    bool started_in_reset = in_reset();
    while (true) {
      apb_ready_ = false;
      step();
      ++access_cycles;
      if (apb_ready_) break;
      if (access_cycles > 64) {
        fail("APB %s 0x%04X never completed", write ? "write" : "read", addr);
        break;
      }
    }
    result.data = apb_data_;
    result.error = apb_error_;
    result.wait_states = access_cycles - 1;
    if (!result.error) track_register(write, addr, write ? data : result.data, strobe);
    if (check_wait && !started_in_reset && result.wait_states != 1)
      fail("APB %s 0x%04X took %d wait states, expected 1", write ? "write" : "read", addr,
           result.wait_states);
    apb_idle();
    return result;
  }
  uint32_t read(uint16_t addr) {
    ApbResult r = apb(false, addr);
    if (r.error) fail("APB read 0x%04X returned PSLVERR", addr);
    return r.data;
  }
  void write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF) {
    ApbResult r = apb(true, addr, data, strobe);
    if (r.error) fail("APB write 0x%04X returned PSLVERR", addr);
  }
  void apb_idle() {
    dut_->psel = 0;
    dut_->penable = 0;
    dut_->pwrite = 0;
    dut_->paddr = uint16_t(rng_());
    dut_->pwdata = uint32_t(rng_());
    dut_->pstrb = 0;
    dut_->pprot = 0;
    apb_active_ = false;
  }

  LaneStatus status(int phys) const {
    uint64_t s = get_bits(dut_->lm_status, phys * 10, 10);
    return LaneStatus{bool(s >> 9 & 1), bool(s >> 8 & 1), bool(s >> 7 & 1), bool(s >> 2 & 1),
                      bool(s >> 1 & 1),  bool(s & 1),      int(s >> 3 & 0xF)};
  }

  // Software bring-up: loop settings, taps from the model and bonding
  void bring_up(bool bond = true, bool freq_share = true) {
    int gain_target = int(std::lround(16.0 * channel_->mean_abs()));
    std::vector<double> taps = mmse_taps(ChannelConfig{}, cfg_.taps, cfg_.pre, 0.6);
    for (int p = 0; p < cfg_.phys(); ++p) {
      uint32_t agc = read(reg::lane(p, reg::AGC_CFG));
      write(reg::lane(p, reg::AGC_CFG), (agc & ~0xFFu) | uint32_t(std::min(gain_target, 255)));
      if (options_.lane_ctrl >= 0) write(reg::lane(p, reg::LANE_CTRL), uint32_t(options_.lane_ctrl));
      if (!options_.program_taps) continue;
      write(reg::lane(p, reg::BANK_CTRL), 1);
      for (int j = 0; j < cfg_.taps; ++j) {
        if (j == cfg_.pre) continue;
        int q = int(std::lround(taps[j] * 64.0));
        write(reg::lane(p, uint16_t(reg::SHADOW_TAP + 4 * j)), uint32_t(q) & 0xFF);
      }
      write(reg::lane(p, reg::BANK_CTRL), 3);
      wait_until([&] { return !(read(reg::lane(p, reg::BANK_CTRL)) & (1u << 9)); }, 200);
      write(reg::lane(p, reg::BANK_CTRL), 0);
    }
    write(reg::CTRL, (bond ? 1u : 0u) | (freq_share ? 4u : 0u));
  }

  // Waits until every active logical lane has delivered `streak` clean beats
  bool wait_all_clean(int64_t streak, int64_t max_beats, int count = -1) {
    if (count < 0) count = active_count_;
    return wait_until(
        [&] {
          for (int l = 0; l < count; ++l)
            if (streak_[l] < streak) return false;
          return true;
        },
        max_beats);
  }

  int finish(const char* name) {
    std::printf("%s: %lld beats, %lld payload symbols checked, %lld symbol errors, %d check failures\n",
                name, (long long)cycle_, (long long)symbols_checked_, (long long)symbol_errors_,
                errors_);
    // A run that clocked the block must have had its steps checked
    std::printf("phase steps checked: %lld codes in %lld beats, largest %d codes (limit 4)\n",
                (long long)steps_checked_, (long long)step_beats_, largest_step_);
    if (cycle_ > 0 && step_beats_ == 0) fail("the step check saw no beat out of reset");
    std::printf("lanes not tracking: worst drift %lld codes against the common phase from where they stopped "
                "(bound %lld)\n",
                (long long)hold_worst_, (long long)options_.hold_codes);
    for (const auto& point : cover_) std::printf("cover %s: %lld\n", point.first.c_str(), (long long)point.second);
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
    check_model();
    failures_.print();
    if (errors_ == 0) {
      std::printf("TEST PASSED\n");
      return 0;
    }
    std::printf("TEST FAILED\n");
    return 1;
  }

 private:
  void check_model() {
    if (model_error_seen_ || !failures_.model_error(*context_)) return;
    model_error_seen_ = true;
    fail_check(kModelErrorCheck, kModelErrorCheck);
  }

  void drive_adc() {
    bool phy_reset = !dut_->rst_n;
    for (int p = 0; p < cfg_.phys(); ++p) {
      double phi = phy_reset ? 0.0 : double(phi_[p].phase());
      channel_->sample_beat(p, cycle_, phi, samples_.data());
      for (int k = 0; k < cfg_.p; ++k)
        set_bits(dut_->adc_data, (p * cfg_.p + k) * 7, 7, uint64_t(uint8_t(samples_[k])) & 0x7F);
      bool detect = adc_override_[p] >= 0 ? adc_override_[p] != 0 : channel_->signal_detect(p, cycle_);
      set_bits(dut_->adc_valid, p, 1, detect ? 1 : 0);
      detect_[p] = detect;
    }
  }

  void drive_link_manager() {
    dut_->lm_req_ready = link_manager_.ready(rng_) ? 1 : 0;
    LinkManager::Response rsp;
    if (!in_reset() && link_manager_.response(cycle_, rsp)) {
      dut_->lm_rsp_valid = 1;
      uint64_t bits = (uint64_t(rsp.tag & 1) << 12) | (uint64_t(rsp.accept) << 11) |
                      (uint64_t(rsp.logical & 7) << 8) | (uint64_t(rsp.failed & 0xF) << 4) | uint64_t(rsp.spare & 0xF);
      set_bits(dut_->lm_rsp, 0, 13, bits);
      pending_rsp_ = rsp;
    } else {
      dut_->lm_rsp_valid = 0;
      set_bits(dut_->lm_rsp, 0, 13, rng_());
    }
  }

  void observe() {
    const int phys = cfg_.phys();
    bool resetting = in_reset();

    // Reset values
    if (resetting && cycle_ > 0) {
      bool clean = !dut_->m_axis_tvalid && !dut_->pready && !dut_->lm_req_valid && !dut_->lm_rsp_ready &&
                   !dut_->irq && get_bits(dut_->ref_pi_code, 0, 6) == 0;
      for (int p = 0; p < phys; ++p) clean &= get_bits(dut_->pi_code, p * 6, 6) == 0;
      for (int p = 0; p < phys; ++p) clean &= get_bits(dut_->lm_status, p * 10, 10) == 0;
      for (int l = 0; l < cfg_.lanes; ++l) clean &= get_bits(dut_->m_axis_tuser, l, 1) == 1;
      if (!clean) fail("outputs not at their reset values while in reset");
    }
    if (resetting) {
      since_reset_ = 0;
      for (int p = 0; p < phys; ++p) phi_[p].reset();
      ref_phi_.reset();
      group_up_ = false;
      low_run_ = 0;
      req_valid_before_ = false;
      master_ = -1;
      timeout_seen_ = false;
      request_unanswered_ = false;
      hold_from_.assign(phys, -1);
      holding_.assign(phys, false);
      cdr_locked_.assign(phys, false);
      return;
    }

    // Phase codes: step limit and the retiming bound
    int ref_step = ref_phi_.update(int(get_bits(dut_->ref_pi_code, 0, 6)));
    if (std::abs(ref_step) > 4) fail("ref_pi_code moved %d codes in one beat", ref_step);
    ++step_beats_;
    ++steps_checked_;
    largest_step_ = std::max(largest_step_, std::abs(ref_step));
    for (int p = 0; p < phys; ++p) {
      int step = phi_[p].update(int(get_bits(dut_->pi_code, p * 6, 6)));
      if (std::abs(step) > 4) fail("pi_code[%d] moved %d codes in one beat", p, step);
      ++steps_checked_;
      largest_step_ = std::max(largest_step_, std::abs(step));
      if (step == 4 && tracking_signal(p)) cover("pi step of +4 codes");
      if (step == -4 && tracking_signal(p)) cover("pi step of -4 codes");
      int64_t drift = phi_[p].phase() - ref_phi_.phase();
      if (std::llabs(drift) > 2048 && !drift_reported_) {
        fail("lane %d is %lld codes from the common phase, beyond the PHY's 32 UI", p, (long long)drift);
        drift_reported_ = true;
      }
    }

    // APB
    if (apb_active_ && dut_->penable && dut_->pready) {
      apb_ready_ = true;
      apb_data_ = dut_->prdata;
      apb_error_ = dut_->pslverr;
    }

    // Link-manager port
    if (since_reset_ == 0 && dut_->lm_rsp_ready) fail("lm_rsp_ready high in the first cycle out of reset");
    if (since_reset_ > 0 && !dut_->lm_rsp_ready) fail("lm_rsp_ready low outside reset");
    ++since_reset_;
    if (dut_->lm_rsp_valid && dut_->lm_rsp_ready) {
      link_manager_.taken();
      if (pending_rsp_.stale) {
        cover("remap response stale");
      } else {
        cover(pending_rsp_.accept ? "remap response accepted" : "remap response refused");
        request_unanswered_ = false;
      }
      if (!pending_rsp_.stale && !pending_rsp_.accept) refusals_.push_back(cycle_);
    }
    uint64_t req = get_bits(dut_->lm_req, 0, 12);
    if (req_held_ && (!dut_->lm_req_valid || req != held_req_))
      fail("lm_req changed or dropped before it was accepted");
    if (dut_->lm_req_valid && !req_valid_before_) request_cycles_.push_back(cycle_);
    req_valid_before_ = dut_->lm_req_valid;
    req_held_ = dut_->lm_req_valid && !dut_->lm_req_ready;
    held_req_ = req;
    if (dut_->lm_req_valid && dut_->lm_req_ready) {
      RemapRequest r{int(req >> 8 & 7), int(req >> 4 & 0xF), int(req & 0xF), int(req >> 11 & 1)};
      note("remap request logical %d failed %d spare %d tag %d", r.logical, r.failed, r.spare, r.tag);
      cover("remap request");
      request_unanswered_ = true;
      link_manager_.request(r, cycle_);
    }
    RemapRequest move;
    while (link_manager_.accepted(move)) {
      // The partner starts sending the logical lane on the spare
      partner_->send(move.spare, move.logical, cycle_ + 8);
    }

    track_lanes();
    check_output();
    if (monitor_) monitor_();
  }

  // Register writes the bench must follow, and cover points read over APB
  void track_register(bool write, uint16_t addr, uint32_t data, uint8_t strobe) {
    if (addr >= 0x1000) {
      int p = (addr - 0x1000) / 0x200;
      uint16_t offset = uint16_t((addr - 0x1000) % 0x200 & ~3u);
      if (p >= cfg_.phys()) return;
      if (write && offset == reg::LANE_CTRL && (strobe & 1)) lane_ctrl_[p] = data & 0x3F;
      // Aligned lanes only, as the group reads those at the delay shown
      if (!write && offset == reg::DESKEW && status(p).aligned) {
        if (int(data & 0xFF) == cfg_.dmin) cover("lane at deskew delay DMIN");
        if (int(data & 0xFF) == cfg_.deskew_depth - 1) cover("lane at deskew delay DESKEW_DEPTH - 1");
      }
      return;
    }
    uint16_t offset = uint16_t(addr & ~3u);
    if (write && offset == reg::COMMIT && (strobe & 1) && (data & 1)) commit_outstanding_ = true;
    if (!write && offset == reg::LANES_ACTIVE && commit_outstanding_ && !(data & 0x100)) {
      commit_outstanding_ = false;
      uint32_t result = (data >> 16) & 7;
      cover("commit result " + std::to_string(result));
    }
    if (!write && offset == reg::IRQ_STATUS) {
      bool timeout = (data >> 4) & 1;
      if (timeout && !timeout_seen_ && request_unanswered_) cover("remap request timed out");
      timeout_seen_ = timeout;
    }
  }

  // Signal present, out of soft reset and clock recovery on
  bool tracking(int phys) const { return detect_[phys] && !(lane_ctrl_[phys] & 1) && (lane_ctrl_[phys] & 4); }

  // Tracking and CDR-locked on a lane that the channel has not cut to noise.
  // Signal detect stays high for a while after a loss, and a loop that chases
  // noise hits the step limit without tracking anything.
  bool tracking_signal(int phys) const {
    const LaneFault& f = channel_->fault(phys);
    bool lost = f.loss_from >= 0 && cycle_ >= f.loss_from && (f.loss_to < 0 || cycle_ < f.loss_to);
    return tracking(phys) && status(phys).cdr_lock && !lost;
  }

  // Lock edges, the master, and the drift of lanes that are not tracking
  void track_lanes() {
    for (int p = 0; p < cfg_.phys(); ++p) {
      LaneStatus s = status(p);
      if (s.cdr_lock && !cdr_locked_[p]) lock_rise_[p] = cycle_;
      cdr_locked_[p] = s.cdr_lock;
      if (s.master) {
        if (master_ >= 0 && master_ != p) cover("master handoff");
        master_ = p;
      }

      // A lane out of tracking advances by the common step. The check starts
      // a few beats after the bench took it out, to cover the status delay.
      int64_t drift = phi_[p].phase() - ref_phi_.phase();
      if (tracking(p)) {
        hold_from_[p] = -1;
        holding_[p] = false;
        continue;
      }
      if (hold_from_[p] < 0) hold_from_[p] = cycle_ + kHoldSettle;
      if (cycle_ < hold_from_[p]) continue;
      if (!holding_[p]) {
        holding_[p] = true;
        hold_drift_[p] = drift;
        continue;
      }
      int64_t moved = std::llabs(drift - hold_drift_[p]);
      hold_worst_ = std::max(hold_worst_, moved);
      if (moved > options_.hold_codes && !hold_reported_) {
        fail("lane %d is not tracking and has moved %lld codes against the common phase (bound %lld)", p,
             (long long)moved, (long long)options_.hold_codes);
        hold_reported_ = true;
      }
    }
  }

  void check_output() {
    const int lanes = cfg_.lanes;
    bool valid = dut_->m_axis_tvalid;
    if (!valid) {
      bool zero = true;
      for (int l = 0; l < lanes; ++l) zero &= get_bits(dut_->m_axis_tuser, l, 1) == 1;
      for (int i = 0; i < lanes * cfg_.p * 2 && zero; i += 64)
        zero &= get_bits(dut_->m_axis_tdata, i, std::min(64, lanes * cfg_.p * 2 - i)) == 0;
      if (!zero) fail("TVALID low with TDATA not zero or TUSER not all ones");
      // The group's marker beat carries no payload and breaks no lane's streak
      if (!group_up_ || low_run_ > 0)
        for (int l = 0; l < lanes; ++l) streak_[l] = 0;
      if (group_up_) {
        ++low_run_;
        if (low_run_ == 1) {
          // The group's marker beat: the partner sent a marker at next_beat
          ++marker_reads_;
          cover("group marker beat");
          for (int p = 0; p < cfg_.phys(); ++p)
            cover("marker read, lane " + std::to_string(p) + (status(p).aligned ? " aligned" : " not aligned"));
          if (!partner_->is_marker(next_beat_) && !stale_phase_ok_)
            fail("TVALID low where the partner sent payload beat %lld", (long long)next_beat_);
          ++next_beat_;
        } else if (low_run_ == 2) {
          if (!allow_group_down_) fail("TVALID low for two beats in a row: group went down");
          group_up_ = false;
        }
      }
      return;
    }

    if (!group_up_) {
      // First beat of a new group: the beat before was the group's marker beat
      group_up_ = true;
      int64_t marker = partner_->marker_at_or_before(cycle_ - 1);
      next_beat_ = marker + 1;
      note("group up, first payload beat %lld", (long long)next_beat_);
    }
    low_run_ = 0;
    if (partner_->is_marker(next_beat_)) {
      // The output beat is the partner's marker beat: it carries no payload,
      // and the next output beat is compared with the next partner beat
      bool all_flagged = true;
      for (int l = 0; l < lanes; ++l) all_flagged &= get_bits(dut_->m_axis_tuser, l, 1) == 1;
      if (!(stale_phase_ok_ && all_flagged))
        fail("TVALID high where the partner sent its marker beat %lld", (long long)next_beat_);
      for (int l = 0; l < cfg_.lanes; ++l) streak_[l] = 0;
      ++next_beat_;
      return;
    }

    for (int l = 0; l < lanes; ++l) {
      bool flagged = get_bits(dut_->m_axis_tuser, l, 1);
      int base = l * cfg_.p * 2;
      if (flagged) {
        for (int i = 0; i < cfg_.p * 2; i += 64)
          if (get_bits(dut_->m_axis_tdata, base + i, std::min(64, cfg_.p * 2 - i)) != 0) {
            fail("lane %d erased with TDATA not zero", l);
            break;
          }
        streak_[l] = 0;
        ++erased_[l];
        cover("erased beat");
        continue;
      }
      if (l >= active_count_) fail("lane %d not erased although it is outside the active count", l);
      if (must_erase_[l] || cycle_ < must_erase_to_[l]) fail("lane %d not erased although the test requires it", l);
      const uint8_t* expected = partner_->payload(l, next_beat_);
      if (!expected) {
        fail("lane %d: no payload held for beat %lld", l, (long long)next_beat_);
        continue;
      }
      int wrong = 0;
      for (int k = 0; k < cfg_.p; ++k)
        wrong += int(get_bits(dut_->m_axis_tdata, base + 2 * k, 2)) != expected[k];
      symbols_checked_ += cfg_.p;
      symbol_errors_ += wrong;
      lane_errors_[l] += wrong;
      if (wrong) {
        streak_[l] = 0;
        int allowed = wrong_allowed_[l] >= 0 ? wrong_allowed_[l] : options_.strict ? 0 : cfg_.p / 4;
        if (wrong > allowed)
          fail("lane %d: unflagged beat %lld has %d of %d symbols wrong", l, (long long)next_beat_, wrong,
               cfg_.p);
      } else {
        ++streak_[l];
        ++clean_[l];
      }
    }
    ++next_beat_;
  }

  BuildConfig cfg_;
  BenchOptions options_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Dut> dut_;
  std::unique_ptr<Partner> partner_;
  std::unique_ptr<Channel> channel_;
  LinkManager link_manager_;
  std::vector<PhaseTracker> phi_;
  PhaseTracker ref_phi_;
  std::vector<int8_t> samples_;
  std::vector<int> adc_override_;
  std::vector<bool> detect_;
  std::vector<uint32_t> lane_ctrl_;
  std::vector<int64_t> hold_from_, hold_drift_, lock_rise_;
  std::vector<bool> holding_, cdr_locked_;
  int64_t hold_worst_ = 0;
  bool hold_reported_ = false;
  int master_ = -1;
  bool commit_outstanding_ = false, timeout_seen_ = false, request_unanswered_ = false;
  bool req_valid_before_ = false;
  std::vector<int64_t> request_cycles_;
  std::vector<int64_t> refusals_;
  std::function<void()> monitor_;
  static constexpr uint32_t kLaneCtrlReset = 0x3E;
  static constexpr int64_t kHoldSettle = 16;
  // Points printed in every run, hit or not
  static constexpr const char* kCoverPoints[] = {
      "group marker beat",
      "erased beat",
      "pi step of +4 codes",
      "pi step of -4 codes",
      "remap request",
      "remap response accepted",
      "remap response refused",
      "remap response stale",
      "remap request timed out",
      "commit result 0",
      "commit result 1",
      "commit result 2",
      "commit result 3",
      "commit result 4",
      "commit result 5",
      "master handoff",
      "bank swap at a marker word",
      "bank swap on a marker beat",
      "lane at deskew delay DMIN",
      "lane at deskew delay DESKEW_DEPTH - 1",
  };
  int64_t cycle_ = 0;
  int reset_window_ = 2;
  int errors_ = 0;
  FailureTally failures_;
  bool model_error_seen_ = false;
  bool watchdog_fired_ = false;
  bool drift_reported_ = false;

  bool apb_active_ = false, apb_ready_ = false, apb_error_ = false;
  uint32_t apb_data_ = 0;
  bool req_held_ = false;
  uint64_t held_req_ = 0;
  LinkManager::Response pending_rsp_{};

  bool group_up_ = false;
  bool allow_group_down_ = false;
  bool stale_phase_ok_ = false;
  int low_run_ = 0;
  int64_t next_beat_ = 0;
  int64_t marker_reads_ = 0;
  int active_count_ = 0;
  std::vector<bool> must_erase_;
  std::vector<int64_t> must_erase_to_;
  std::vector<int> wrong_allowed_;
  int64_t since_reset_ = 0;
  std::vector<int64_t> streak_, clean_, erased_, lane_errors_;
  int64_t symbol_errors_ = 0, symbols_checked_ = 0;
  int64_t step_beats_ = 0, steps_checked_ = 0;
  int largest_step_ = 0;
  std::map<std::string, int64_t> cover_;
};

}  // namespace ajr
