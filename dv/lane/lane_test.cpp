// Lane harness: one physical lane from the ADC to its aligned, tagged beats, against the
// partner, channel and PHY model of lane_link.h.
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_lane_dut.h"
#include "../top/failures.h"
#include "lane_link.h"
#include "verilated.h"

namespace {

// Register reset values of the interface specification
constexpr uint32_t kLaneCtrlReset = 0x3E;
constexpr uint32_t kFeTrimReset = 0x80;
constexpr uint32_t kAgcCfgReset = 0x423;
constexpr uint32_t kCdrCfgReset = 0x00100A04;
constexpr uint32_t kAdaptCfgReset = 0x0100000B;
constexpr uint32_t kHealthMseReset = 0x0400;
constexpr uint32_t kHealthCfgReset = 0x00040408;
constexpr uint32_t kFreqCtrlReset = 0x0000080F;
// HEALTH_ENERGY resets with the excursion check on only where K = 32 (P = 160)
constexpr uint32_t kHealthEnergyReset = 0xC030;
constexpr uint32_t kHealthEnergyResetSmall = 0x0030;
constexpr uint32_t kBuildReset = 0xFFFFFFFFu;
constexpr uint32_t kQualityLimitReset = 0x3000;

constexpr int kMaxColdLock = 30000;
constexpr int kLevelUnit = 16;  // front-end LSB per level unit at the default levels
constexpr int kAlpha = 154;
constexpr int kDefaultLevels[4] = {-48, -16, 16, 48};
constexpr double kMaxEqRms = 6.0;

struct Options {
  double ppm = 0.0;
  double snr_db = 25.0;
  int64_t check_beats = 9000;
  int64_t watchdog = 120000;
  uint64_t seed = 1;
  double start_phase = 0.3;
  int marker_phase = 1000;
  int64_t trace = 0;  // beats between state lines while waiting for lock, 0 for none
  uint32_t lane_ctrl = kLaneCtrlReset;
  bool freq_share = true;
  uint32_t adapt_cfg = kAdaptCfgReset;
  // Quality hold: "hold" adds noise bursts to a locked lane, "limit" lowers the error-energy
  // limit until the quality limit fails the lane
  std::string quality;
  int noise_beats = 12;
  double noise_snr_db = 10.0;
  uint32_t quality_limit = kQualityLimitReset;
  uint32_t health_cfg = kHealthCfgReset;
  uint32_t health_energy = kBuildReset;
  // Frequency step of the partner, phase continuous, step_after beats after the first aligned
  // marker, with step_trace beats of per-beat lines from the step on
  double step_ppm = 0.0;
  bool step = false;
  int64_t step_after = 500;
  int64_t step_trace = 0;
  // With step_fix_word = W (0 or more) the PHY takes the step out of its sampling phase from word W
  // of the ramp on, as if a perfect correction of the lane's phase and frequency landed there
  int64_t step_fix_word = -1;
};

std::string plusarg(VerilatedContext* ctx, const char* name) {
  std::string key = std::string(name) + "=";
  const char* match = ctx->commandArgsPlusMatch(key.c_str());
  if (!match || !*match) return "";
  return std::string(match).substr(key.size() + 1);
}

Options parse(VerilatedContext* ctx) {
  Options o;
  std::string v;
  if (!(v = plusarg(ctx, "ppm")).empty()) o.ppm = std::stod(v);
  if (!(v = plusarg(ctx, "snr")).empty()) o.snr_db = std::stod(v);
  if (!(v = plusarg(ctx, "beats")).empty()) o.check_beats = std::stoll(v);
  if (!(v = plusarg(ctx, "watchdog")).empty()) o.watchdog = std::stoll(v);
  if (!(v = plusarg(ctx, "seed")).empty()) o.seed = std::stoull(v);
  if (!(v = plusarg(ctx, "start_phase")).empty()) o.start_phase = std::stod(v);
  if (!(v = plusarg(ctx, "marker_phase")).empty()) o.marker_phase = std::stoi(v);
  if (!(v = plusarg(ctx, "trace")).empty()) o.trace = std::stoll(v);
  if (!(v = plusarg(ctx, "lane_ctrl")).empty()) o.lane_ctrl = std::stoul(v, nullptr, 0);
  if (!(v = plusarg(ctx, "freq_share")).empty()) o.freq_share = std::stoi(v) != 0;
  if (!(v = plusarg(ctx, "adapt_cfg")).empty()) o.adapt_cfg = std::stoul(v, nullptr, 0);
  o.quality = plusarg(ctx, "quality");
  if (!(v = plusarg(ctx, "noise_beats")).empty()) o.noise_beats = std::stoi(v);
  if (!(v = plusarg(ctx, "noise_snr")).empty()) o.noise_snr_db = std::stod(v);
  if (!(v = plusarg(ctx, "quality_limit")).empty()) o.quality_limit = std::stoul(v, nullptr, 0);
  if (!(v = plusarg(ctx, "health_cfg")).empty()) o.health_cfg = std::stoul(v, nullptr, 0);
  if (!(v = plusarg(ctx, "health_energy")).empty()) o.health_energy = std::stoul(v, nullptr, 0);
  if (!(v = plusarg(ctx, "step_ppm")).empty()) {
    o.step_ppm = std::stod(v);
    o.step = true;
  }
  if (!(v = plusarg(ctx, "step_after")).empty()) o.step_after = std::stoll(v);
  if (!(v = plusarg(ctx, "step_trace")).empty()) o.step_trace = std::stoll(v);
  if (!(v = plusarg(ctx, "step_fix_word")).empty()) o.step_fix_word = std::stoll(v);
  return o;
}

int errors = 0;
ajr::FailureTally failures;

// Counted by its format, so the runner can tell one check from another
void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("ERROR: ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  failures.add(format);
  errors++;
}

// Packed-array access of the flat ports, which are 64-bit or wide words by build
uint32_t word_at(uint64_t value, int i) { return i < 2 ? static_cast<uint32_t>(value >> (32 * i)) : 0; }

template <std::size_t N>
uint32_t word_at(const VlWide<N>& value, int i) {
  return i < static_cast<int>(N) ? value[i] : 0;
}

template <typename T>
uint32_t get_bits(const T& value, int lsb, int width) {
  uint64_t pair = word_at(value, lsb / 32);
  if ((lsb % 32) + width > 32) pair |= static_cast<uint64_t>(word_at(value, lsb / 32 + 1)) << 32;
  return static_cast<uint32_t>((pair >> (lsb % 32)) & ((1ULL << width) - 1));
}

int sign_extend(uint32_t value, int width) {
  int v = static_cast<int>(value);
  return (v & (1 << (width - 1))) ? v - (1 << width) : v;
}

int expected_level(int a, int b) {
  int product = kAlpha * kDefaultLevels[b] + 128;
  int scaled = product >= 0 ? product >> 8 : -((-product + 255) >> 8);
  return kDefaultLevels[a] + scaled;
}

class Bench {
 public:
  Bench(VerilatedContext* ctx, const Options& o)
      : o_(o), dut_(std::make_unique<Vtb_lane_dut>(ctx, "lane")) {
    dut_->eval();
    p_ = static_cast<int>(dut_->build_p);
    taps_ = static_cast<int>(dut_->build_taps);
    pre_ = static_cast<int>(dut_->build_pre);
    if (o_.health_energy == kBuildReset) o_.health_energy = p_ >= 128 ? kHealthEnergyReset : kHealthEnergyResetSmall;
    partner_ = std::make_unique<lane::Partner>(p_, 0, o.marker_phase,
                                               static_cast<uint32_t>(0x1234567 + o.seed * 977));
    lane::ChannelParams params;
    params.p = p_;
    params.ppm = o.ppm;
    params.snr_db = o.snr_db;
    params.start_phase = o.start_phase;
    params.seed = o.seed;
    channel_ = std::make_unique<lane::Channel>(params, *partner_);
  }

  // The coverage counters live in the model, so they are written before it goes
  ~Bench() {
#if VM_COVERAGE
    dut_->contextp()->coveragep()->write();
    dut_->contextp()->coveragep()->clear();
#endif
  }

  Vtb_lane_dut& dut() { return *dut_; }
  int p() const { return p_; }
  uint32_t health_energy() const { return o_.health_energy; }
  int pre() const { return pre_; }
  int64_t beat() const { return beat_; }
  lane::Partner& partner() { return *partner_; }
  void set_snr_db(double snr_db) { channel_->set_snr_db(snr_db); }
  // The partner's new frequency from the first sample of the next ADC word on
  void set_frequency(double ppm) { channel_->set_frequency(ppm, static_cast<double>(p_) * (beat_ + 1)); }

  // From word `word` of a step of `delta` that starts with the next ADC word, every word is
  // sampled where the partner would have been without the step, at the middle of the word
  void fix_step_from(int64_t word, double delta) {
    fix_from_ = beat_ + 1 + word;
    fix_start_ = static_cast<double>(p_) * static_cast<double>(beat_ + 1);
    fix_delta_ = delta;
  }

  // Symbol index minus sample index of a cycle's ADC word, and its mid-beat phase error in UI
  int64_t symbol_offset(int64_t cycle) const {
    auto it = offset_.find(cycle);
    return it == offset_.end() ? INT64_MIN : it->second;
  }
  double phase_error() const { return phase_error_; }

  void configure() {
    auto& d = *dut_;
    d.rst_n = 0;
    d.adc_valid = 1;
    d.lane_ctrl = o_.lane_ctrl;
    d.fe_offset = 0;
    d.fe_trim = kFeTrimReset;
    int target = static_cast<int>(std::lround(kLevelUnit * channel_->mean_abs(200000)));
    d.agc_cfg = (kAgcCfgReset & ~0xFFu) | static_cast<uint32_t>(std::min(target, 255));
    d.cdr_cfg = kCdrCfgReset;
    d.adapt_cfg = o_.adapt_cfg;
    d.bank_sw_own = 0;
    d.bank_commit = 0;
    d.bank_wr_valid = 0;
    d.health_mse = kHealthMseReset;
    d.health_cfg = o_.health_cfg;
    d.health_energy = o_.health_energy;
    d.quality_limit = o_.quality_limit;
    d.freq_share_en = o_.freq_share ? 1 : 0;
    d.freq_ctrl = kFreqCtrlReset;
    d.hunt_restart_next = 0;
    d.hunt_id = 0;
    d.hunt_id_valid = 0;
    std::printf("P %d, %d taps (%d pre), %+.0f ppm, SNR %.1f dB, AGC target %d\n", p_, taps_,
                pre_, o_.ppm, o_.snr_db, target);
    form_word(0, 0.0);
  }

  void release_reset() {
    dut_->rst_n = 0;
    for (int i = 0; i < 4; i++) cycle();
    dut_->rst_n = 1;
  }

  // Software bank load: own the shadow, write the taps, commit, release
  void load_bank() {
    auto& d = *dut_;
    std::vector<int> taps = channel_->design_taps(taps_, pre_, 0.6);
    std::string text;
    for (int t : taps) text += " " + std::to_string(t);
    std::printf("bank taps:%s\n", text.c_str());
    d.bank_sw_own = 1;
    cycle();
    for (int j = 0; j < taps_; j++) {
      if (j == pre_) continue;
      d.bank_wr_valid = 1;
      d.bank_wr_kind = 0;
      d.bank_wr_index = static_cast<uint32_t>(j);
      d.bank_wr_data = static_cast<uint32_t>(taps[j]) & 0xFF;
      cycle();
    }
    d.bank_wr_valid = 0;
    d.bank_commit = 1;
    cycle();
    d.bank_commit = 0;
    int waited = 0;
    while (d.swap_pending && waited < 200) {
      cycle();
      waited++;
    }
    if (d.swap_pending) fail("bank commit still pending after 200 beats");
    d.bank_sw_own = 0;
    cycle();
  }

  // One beat: the code of this beat sets the phase of the next word
  void cycle() {
    auto& d = *dut_;
    d.clk = 0;
    d.eval();
    int code = d.pi_code;
    if (!d.rst_n) {
      phase_ = 0.0;
    } else {
      int move = ((code - code_ + 32) & 63) - 32;
      if (move < -4 || move > 4) fail("code moved by %d codes in beat %lld", move, (long long)beat_);
      phase_ += move;
    }
    code_ = code;
    d.clk = 1;
    d.eval();
    beat_++;
    if (beat_ > o_.watchdog) {
      fail("cycle watchdog of %lld beats expired", (long long)o_.watchdog);
      failures.print();
      std::printf("TEST FAILED\n");
      std::exit(1);
    }
    form_word(beat_, phase_);
  }

 private:
  void form_word(int64_t cycle, double phase) {
    auto& d = *dut_;
    if (cycle >= fix_from_) {
      double middle = static_cast<double>(p_) * static_cast<double>(cycle) + p_ / 2.0;
      phase -= 64.0 * fix_delta_ * (middle - fix_start_);
    }
    channel_->word(cycle, phase, word_);
    for (std::size_t i = 0; i < sizeof(d.adc_data) / sizeof(d.adc_data[0]); i++) d.adc_data[i] = 0;
    for (int k = 0; k < p_; k++) {
      uint32_t bits = static_cast<uint32_t>(word_[k]) & 0x7F;
      int pos = k * 7;
      d.adc_data[pos / 32] |= bits << (pos % 32);
      if (pos % 32 > 25) d.adc_data[pos / 32 + 1] |= bits >> (32 - pos % 32);
    }
    double base = static_cast<double>(p_) * static_cast<double>(cycle) + phase / 64.0;
    double u0 = channel_->position(base);
    auto nearest = static_cast<int64_t>(std::llround(u0));
    offset_[cycle] = nearest - static_cast<int64_t>(p_) * cycle;
    double mid = channel_->position(base + p_ / 2.0);
    phase_error_ = mid - std::round(mid);
    if (offset_.size() > 4096) offset_.erase(offset_.begin());
  }

  Options o_;
  std::unique_ptr<Vtb_lane_dut> dut_;
  std::unique_ptr<lane::Partner> partner_;
  std::unique_ptr<lane::Channel> channel_;
  int p_ = 0;
  int taps_ = 0;
  int pre_ = 0;
  int64_t beat_ = 0;
  double phase_ = 0.0;
  int code_ = 0;
  double phase_error_ = 0.0;
  int64_t fix_from_ = INT64_MAX;
  double fix_start_ = 0.0;
  double fix_delta_ = 0.0;
  std::vector<int> word_;
  std::map<int64_t, int64_t> offset_;
};

// Symbol index of the ADC sample `delay` samples before position k of the output at `cycle`
int64_t sent_index(Bench& bench, int64_t cycle, int k, int64_t delay) {
  int64_t sample = static_cast<int64_t>(bench.p()) * cycle + k - delay;
  int64_t word = sample >= 0 ? sample / bench.p() : -1;
  int64_t offset = bench.symbol_offset(word);
  if (offset == INT64_MIN) return -1;
  return sample + offset;
}

// Finds the sample delay of a datapath output by trying every delay over a few beats
template <typename Score>
int64_t find_delay(Bench& bench, int64_t max_delay, Score score) {
  int64_t best = -1;
  double best_score = 1e300;
  for (int64_t delay = 0; delay <= max_delay; delay++) {
    double s = score(delay);
    if (s < best_score) {
      best_score = s;
      best = delay;
    }
  }
  return best;
}

// One line of lane state with the equalizer's error at its specified delay, for bring-up
void trace_state(Bench& bench) {
  auto& d = bench.dut();
  const int p = bench.p();
  double sum = 0.0;
  int count = 0;
  if (d.eq_valid) {
    for (int k = 0; k < p; k++) {
      int64_t n = sent_index(bench, bench.beat(), k, 3 * p + bench.pre());
      if (n < 1) continue;
      int e = sign_extend(get_bits(d.eq_data, k * 8, 8), 8) -
              expected_level(bench.partner().symbol_level(n), bench.partner().symbol_level(n - 1));
      sum += static_cast<double>(e) * e;
      count++;
    }
  }
  std::printf(
      "trace beat=%lld train=%d tracking=%d lock=%d integrator=%.4f agc_gain=%d settled=%d "
      "phase_ui=%+.3f eq_rms=%.2f mse=%u quality=%d freq_valid=%d\n",
      (long long)bench.beat(), d.train_state, d.tracking, d.cdr_lock,
      sign_extend(d.integrator, 24) / 65536.0, d.agc_gain, d.agc_settled, bench.phase_error(),
      count ? std::sqrt(sum / count) : -1.0, d.mse, d.quality_ok, d.freq_valid);
  std::printf("trace bank taps");
  for (int j = 0; j < static_cast<int>(d.build_taps); j++) {
    std::printf(" %d", sign_extend(get_bits(d.active_taps, j * 8, 8), 8));
  }
  std::printf(" levels");
  for (int a = 0; a < 4; a++) std::printf(" %d", sign_extend(get_bits(d.active_levels, a * 8, 8), 8));
  std::printf("\n");
}

int run(VerilatedContext* ctx, const Options& o) {
  Bench bench(ctx, o);
  auto& d = bench.dut();
  const int p = bench.p();
  bench.configure();
  bench.release_reset();
  int64_t start = bench.beat();
  bench.load_bank();

  // Clock recovery lock. With clock recovery disabled the lane samples at the channel's own
  // phase, which checks the datapath alone.
  bool open_loop = !(o.lane_ctrl & 0x4);
  int64_t lock = -1;
  for (int64_t i = 0; open_loop && i < 3000; i++) {
    bench.cycle();
    if (o.trace > 0 && i % o.trace == 0) trace_state(bench);
  }
  if (open_loop) lock = 0;
  for (int64_t i = 0; i < 2 * kMaxColdLock && lock < 0; i++) {
    bench.cycle();
    if (d.cdr_lock) lock = bench.beat() - start;
    if (o.trace > 0 && i % o.trace == 0) trace_state(bench);
  }
  std::printf("RESULT cdr_lock beats=%lld limit=%d train_state=%d agc_gain=%d integrator=%.4f\n",
              (long long)lock, kMaxColdLock, d.train_state, d.agc_gain,
              sign_extend(d.integrator, 24) / 65536.0);
  if (lock < 0 || lock > kMaxColdLock) {
    fail("no clock recovery lock within %d beats", kMaxColdLock);
    return 1;
  }

  // Let adaptation start, then check the AGC
  for (int i = 0; i < 2000; i++) bench.cycle();
  int gain = d.agc_gain;
  std::printf("RESULT agc gain=%d settled=%d train_state=%d freq_valid=%d freq=%.4f\n", gain,
              d.agc_settled, d.train_state, d.freq_valid, sign_extend(d.freq, 22) / 65536.0);
  if (!d.agc_settled) fail("AGC not settled");
  // 8 ADC LSB per level unit in, 16 out, trim 1.0: gain near 2.0 (256)
  if (gain < 230 || gain > 282) fail("AGC gain %d far from 256", gain);
  if (!open_loop && !d.cdr_lock) fail("clock recovery lost lock during adaptation");

  // Equalized values against the expected levels of the sent symbols
  std::vector<std::vector<int>> eq_beats;
  std::vector<int64_t> eq_cycles;
  for (int i = 0; i < 32; i++) {
    bench.cycle();
    if (!d.eq_valid) continue;
    std::vector<int> values(p);
    for (int k = 0; k < p; k++) values[k] = sign_extend(get_bits(d.eq_data, k * 8, 8), 8);
    eq_beats.push_back(values);
    eq_cycles.push_back(bench.beat());
  }
  if (eq_beats.size() < 16) {
    fail("equalizer output not valid");
    return 1;
  }
  auto eq_error = [&](int64_t delay, double& rms, int& worst) {
    double sum = 0.0;
    int count = 0;
    worst = 0;
    for (size_t b = 0; b < eq_beats.size(); b++) {
      for (int k = 0; k < p; k++) {
        int64_t n = sent_index(bench, eq_cycles[b], k, delay);
        if (n < 1) return false;
        int e = eq_beats[b][k] - expected_level(bench.partner().symbol_level(n),
                                                bench.partner().symbol_level(n - 1));
        sum += static_cast<double>(e) * e;
        worst = std::max(worst, std::abs(e));
        count++;
      }
    }
    rms = std::sqrt(sum / count);
    return true;
  };
  int64_t eq_delay = find_delay(bench, 8 * p, [&](int64_t delay) {
    double rms;
    int worst;
    return eq_error(delay, rms, worst) ? rms : 1e300;
  });
  double eq_rms = 0.0;
  int eq_worst = 0;
  eq_error(eq_delay, eq_rms, eq_worst);
  // Front end 1 beat and FFE 2 beats after the ADC word, window shifted back by NUM_PRE
  int64_t eq_spec = 3 * p + bench.pre();
  std::printf("RESULT equalizer delay=%lld samples (expected %lld) rms_error=%.2f LSB worst=%d\n",
              (long long)eq_delay, (long long)eq_spec, eq_rms, eq_worst);
  if (eq_delay != eq_spec) fail("equalizer output sits %lld samples from the ADC sample, expected %lld",
                                (long long)eq_delay, (long long)eq_spec);
  if (eq_rms > kMaxEqRms) fail("equalized values %.2f LSB RMS from the expected levels", eq_rms);

  // Detector decisions against the sent symbols, at one fixed offset
  std::vector<std::vector<int>> det_beats;
  std::vector<int64_t> det_cycles;
  for (int i = 0; i < 16; i++) {
    bench.cycle();
    if (!d.det_valid) continue;
    std::vector<int> bits(p);
    for (int k = 0; k < p; k++) bits[k] = static_cast<int>(get_bits(d.det_data, k * 2, 2));
    det_beats.push_back(bits);
    det_cycles.push_back(bench.beat());
  }
  if (det_beats.size() < 8) {
    fail("detector output not valid");
    return 1;
  }
  auto det_wrong = [&](int64_t delay) {
    int wrong = 0;
    for (size_t b = 0; b < det_beats.size(); b++) {
      for (int k = 0; k < p; k++) {
        int64_t n = sent_index(bench, det_cycles[b], k, delay);
        if (n < 0 || det_beats[b][k] != bench.partner().symbol_bits(n)) wrong++;
      }
    }
    return static_cast<double>(wrong);
  };
  int64_t det_delay = find_delay(bench, 64 * p, det_wrong);
  int det_best = static_cast<int>(det_wrong(det_delay));
  // The equalizer's delay, the detector's latency in beats, and its window moved back by the
  // overlap
  int acs = static_cast<int>(d.build_acs_per_stage);
  int overlap = static_cast<int>(d.build_mlse_overlap);
  int steps = static_cast<int>(d.build_mlse_block) + 2 * overlap;
  int64_t det_spec = eq_spec + static_cast<int64_t>((steps + acs - 1) / acs + 4) * p + overlap;
  std::printf("RESULT detector delay=%lld samples (expected %lld) wrong=%d of %zu in the search window\n",
              (long long)det_delay, (long long)det_spec, det_best, det_beats.size() * p);
  if (det_best > 0) fail("detector decisions differ from the sent symbols at every offset");
  if (det_delay != det_spec) fail("detector output sits %lld samples from the ADC sample, expected %lld",
                                  (long long)det_delay, (long long)det_spec);

  // Run on: detector errors, marker lock, aligned beats and their tags
  int64_t det_symbols = 0;
  int64_t det_errors = 0;
  int64_t marker_lock_beat = -1;
  int64_t expected_beat = -1;  // partner beat due at the lane output
  int64_t aligned_beats = 0;
  int64_t aligned_wrong = 0;
  int64_t markers_seen = 0;
  int64_t not_good = 0;
  int64_t slips = 0;
  int64_t last_offset = bench.symbol_offset(bench.beat());
  double phase_sum = 0.0;
  double phase_sq = 0.0;
  int64_t phase_count = 0;
  int64_t marker_deadline = bench.beat() + 3 * lane::kMarkerPeriod;
  int64_t end = -1;

  // Quality hold as the interface specification gives it: a drop of a CDR-locked lane holds it
  // erased, keeping its marker lock, until the first good marker at its locked position written
  // with CDR lock 128 cycles or more after the last cycle with a check firing, which is written
  // good
  const bool hold_mode = o.quality == "hold";
  const bool limit_mode = o.quality == "limit";
  if (!o.quality.empty() && !hold_mode && !limit_mode) {
    fail("unknown +quality=%s", o.quality.c_str());
    return 1;
  }
  // Noise bursts after the first aligned marker, in ADC words: one inside the period, one late in
  // the next, one after the ADC word of the third marker but before that marker leaves the lane,
  // so that the marker is written while the check fires, one that ends about 110 cycles before
  // a marker is written, which is too soon, and one that ends about 170 cycles before
  const std::vector<int64_t> noise_offsets = {1000, lane::kMarkerPeriod + 2600,
                                              3 * lane::kMarkerPeriod - 20,
                                              5 * lane::kMarkerPeriod - 140,
                                              7 * lane::kMarkerPeriod - 200};
  constexpr int64_t kHoldQuiet = 128;
  int64_t last_low = INT64_MIN / 2;
  int64_t markers_too_soon = 0;
  int64_t first_marker_out = -1;
  int markers_out = 0;
  bool held = false;
  int64_t drops = 0;
  int64_t holds_ended = 0;
  int64_t markers_in_drop = 0;
  int64_t good_mismatch = 0;
  int64_t good_wrong = 0;
  int64_t cdr_losses = 0;
  int64_t hold_start = -1;
  int64_t failed_at = -1;
  int64_t restore_at = -1;
  int64_t released_at = -1;
  int64_t recovered_at = -1;
  bool timeout_seen = false;
  int64_t step_beat = -1;
  double step_base_sum = 0.0;
  int64_t step_base_count = 0;
  double step_base = 0.0;
  double step_peak = 0.0;
  int64_t step_peak_beat = -1;
  int64_t step_det_errors = 0;
  int64_t step_window_errors = 0;
  int64_t base_det_errors = 0;
  int64_t base_beats = 0;
  int64_t step_not_good = 0;
  int64_t step_good_wrong = 0;
  int64_t step_drops = 0;
  int64_t step_first_drop = -1;
  bool was_ok = true;

  while (end < 0 || bench.beat() < end) {
    bench.cycle();
    int64_t now = bench.beat();
    if (o.trace > 0 && now % o.trace == 0) trace_state(bench);
    int64_t offset = bench.symbol_offset(now);
    if (offset != last_offset) slips++;
    last_offset = offset;
    phase_sum += bench.phase_error();
    phase_sq += bench.phase_error() * bench.phase_error();
    phase_count++;

    int det_wrong_now = 0;
    if (d.det_valid) {
      for (int k = 0; k < p; k++) {
        int64_t n = sent_index(bench, now, k, det_delay);
        if (n < 0) continue;
        det_symbols++;
        if (static_cast<int>(get_bits(d.det_data, k * 2, 2)) != bench.partner().symbol_bits(n)) {
          det_wrong_now++;
          if (det_errors < 5) {
            std::printf("detector error at beat %lld position %d\n", (long long)now, k);
          }
          det_errors++;
        }
      }
    }

    if (marker_lock_beat < 0) {
      if (d.marker_lock) {
        marker_lock_beat = now;
        std::printf("RESULT marker_lock beat=%lld id=%d\n", (long long)now, d.marker_id);
        if (d.marker_id != 0) fail("marker lock with ID %d, expected 0", d.marker_id);
        end = now + o.check_beats;
      } else if (now > marker_deadline) {
        fail("no marker lock within three marker periods of detector alignment");
        break;
      }
      continue;
    }

    if (!d.marker_lock) {
      fail("marker lock dropped at beat %lld", (long long)now);
      break;
    }

    // Disturbances
    if (hold_mode && first_marker_out >= 0) {
      for (int64_t offset : noise_offsets) {
        if (now == first_marker_out + offset) bench.set_snr_db(o.noise_snr_db);
        if (now == first_marker_out + offset + o.noise_beats) bench.set_snr_db(o.snr_db);
      }
    }
    if (o.step && first_marker_out >= 0 && step_beat < 0) {
      base_det_errors += det_wrong_now;
      base_beats++;
      if (now >= first_marker_out + o.step_after - 256) {
        step_base_sum += bench.phase_error();
        step_base_count++;
      }
      if (now == first_marker_out + o.step_after) {
        bench.set_frequency(o.ppm + o.step_ppm);
        if (o.step_fix_word >= 0) bench.fix_step_from(o.step_fix_word, o.step_ppm * 1e-6);
        step_beat = now;
        step_base = step_base_sum / static_cast<double>(step_base_count);
        std::printf("frequency step of %+.0f ppm to %+.0f ppm after beat %lld, mean phase %+.4f UI\n",
                    o.step_ppm, o.ppm + o.step_ppm, (long long)now, step_base);
      }
    }
    if (limit_mode && failed_at >= 0 && now == failed_at + 200) {
      d.health_energy = bench.health_energy();
      restore_at = now;
    }

    bool marker_out_good = false;
    bool checked = false;
    int wrong = 0;
    if (d.beat_valid && d.beat_marker) {
      markers_seen++;
      int64_t sent = -1;
      // The partner's marker with this sequence count, searched back from the newest
      int64_t newest = now + 512;
      for (int64_t t = newest; t >= 0 && t > newest - 3 * lane::kMarkerPeriod; t--) {
        if (bench.partner().is_marker_beat(t) &&
            bench.partner().marker_seq(t) == static_cast<int>(d.beat_seq)) {
          sent = t;
          break;
        }
      }
      if (sent < 0) {
        fail("aligned marker with sequence %d matches no sent marker", d.beat_seq);
      } else if (expected_beat >= 0 && sent != expected_beat) {
        fail("aligned marker is sent beat %lld, expected %lld", (long long)sent,
             (long long)expected_beat);
      } else {
        marker_out_good = true;
      }
      expected_beat = sent;
      if (first_marker_out < 0) first_marker_out = now;
      markers_out++;
      // Lower the error-energy limit below the lane's own noise right after a marker, so that
      // no marker ends the hold before the quality limit
      if (limit_mode && markers_out == 2) d.health_energy = (bench.health_energy() & 0xFF00) | 1;
    }
    if (d.beat_valid && expected_beat >= 0) {
      for (int k = 0; k < p; k++) {
        int64_t n = expected_beat * p + k;
        if (static_cast<int>(get_bits(d.beat_data, k * 2, 2)) != bench.partner().symbol_bits(n)) {
          wrong++;
        }
      }
      if (d.beat_marker != bench.partner().is_marker_beat(expected_beat)) {
        fail("marker tag %d on sent beat %lld", d.beat_marker, (long long)expected_beat);
      }
      aligned_beats++;
      if (wrong) {
        if (aligned_wrong < 5) {
          std::printf("aligned beat %lld (sent beat %lld): %d wrong symbols\n", (long long)now,
                      (long long)expected_beat, wrong);
        }
        aligned_wrong++;
      }
      if (!d.beat_good) not_good++;
      expected_beat++;
      checked = true;
    }
    if (step_beat >= 0) {
      double moved = bench.phase_error() - step_base;
      if (std::fabs(moved) > std::fabs(step_peak)) {
        step_peak = moved;
        step_peak_beat = now - step_beat;
      }
      step_det_errors += det_wrong_now;
      if (now - step_beat < 150) step_window_errors += det_wrong_now;
      if (checked && !d.beat_good) step_not_good++;
      if (checked && d.beat_good && wrong) step_good_wrong++;
      if (!d.quality_ok && was_ok) {
        step_drops++;
        if (step_first_drop < 0) step_first_drop = now - step_beat;
      }
      if (now - step_beat < o.step_trace) {
        std::printf("step beat %+lld phase %+.4f quality %d lock %d good %d detector_wrong %d aligned_wrong %d\n",
                    (long long)(now - step_beat), moved, d.quality_ok, d.cdr_lock, d.beat_good, det_wrong_now,
                    wrong);
      }
    }
    was_ok = d.quality_ok;
    if (o.quality.empty()) continue;

    // The hold of the text against the lane's good state, and no wrong beat left good
    if (!d.cdr_lock) cdr_losses++;
    bool expect_good;
    bool marker_ends = held && d.beat_valid && d.beat_marker && marker_out_good && wrong == 0 &&
                       d.cdr_lock && d.quality_ok;
    if (marker_ends && now - last_low < kHoldQuiet) {
      markers_too_soon++;
      std::printf("good marker written at beat %lld, %lld cycles after the last drop\n", (long long)now,
                  (long long)(now - last_low));
      marker_ends = false;
    }
    if (!d.quality_ok) {
      last_low = now;
      if (d.beat_valid && d.beat_marker && marker_out_good && wrong == 0) {
        markers_in_drop++;
        std::printf("good marker written at beat %lld while a check fires\n", (long long)now);
      }
      if (!held) {
        drops++;
        if (hold_start < 0) hold_start = now;
        std::printf("quality drop at beat %lld\n", (long long)now);
      }
      held = true;
      expect_good = false;
    } else if (marker_ends) {
      held = false;
      holds_ended++;
      std::printf("quality hold ends at the marker of beat %lld, %lld cycles after the last drop\n",
                  (long long)now, (long long)(now - last_low));
      if (restore_at >= 0 && released_at < 0) released_at = now;
      expect_good = true;
    } else {
      expect_good = !held;
    }
    expect_good = expect_good && !d.failed;
    if (checked && static_cast<bool>(d.beat_good) != expect_good) {
      if (good_mismatch < 5) {
        std::printf("beat %lld: good %d, the quality hold of the text gives %d\n", (long long)now,
                    d.beat_good, expect_good);
      }
      good_mismatch++;
    }
    if (checked && d.beat_good && wrong) good_wrong++;
    if (d.failed && failed_at < 0) {
      failed_at = now;
      timeout_seen = d.quality_timeout;
    }
    if (released_at >= 0 && recovered_at < 0 && !d.failed) {
      recovered_at = now;
      if (d.quality_timeout) fail("QUALITY_TIMEOUT still set after the lane recovered");
    }
  }

  double mean = phase_count ? phase_sum / phase_count : 0.0;
  double rms = phase_count ? std::sqrt(std::max(0.0, phase_sq / phase_count - mean * mean)) : 0.0;
  std::printf(
      "RESULT run beats=%lld detector_symbols=%lld detector_errors=%lld markers=%lld "
      "aligned_beats=%lld aligned_wrong=%lld not_good=%lld slips=%lld rms_phase_ui=%.4f "
      "mse=%u failed=%d\n",
      (long long)bench.beat(), (long long)det_symbols, (long long)det_errors,
      (long long)markers_seen, (long long)aligned_beats, (long long)aligned_wrong,
      (long long)not_good, (long long)slips, rms, d.mse, d.failed);
  if (o.step) {
    std::printf("RESULT step ppm=%+.0f fix_word=%lld peak_ui=%+.4f peak_beat=%lld quality_drops=%lld first_drop=%lld "
                "not_good=%lld good_wrong=%lld detector_errors=%lld detector_errors_150=%lld errors_before=%lld "
                "beats_before=%lld\n",
                o.step_ppm, (long long)o.step_fix_word, step_peak, (long long)step_peak_beat, (long long)step_drops,
                (long long)step_first_drop, (long long)step_not_good, (long long)step_good_wrong,
                (long long)step_det_errors, (long long)step_window_errors, (long long)base_det_errors,
                (long long)base_beats);
    if (step_beat < 0) fail("the run ended before the frequency step");
    if (step_good_wrong) fail("%lld wrong beats after the step left good", (long long)step_good_wrong);
  }
  if (det_errors && !hold_mode) fail("%lld detector errors", (long long)det_errors);
  if (marker_lock_beat >= 0 && markers_seen < 1) fail("no aligned marker beat");
  if (marker_lock_beat >= 0 && aligned_beats == 0) fail("no aligned beat checked");
  if (aligned_wrong && !hold_mode) {
    fail("%lld aligned beats differ from the sent payload", (long long)aligned_wrong);
  }
  if (not_good && o.quality.empty()) fail("%lld aligned beats without the good tag", (long long)not_good);
  if (slips) fail("%lld cycle slips", (long long)slips);
  if (d.failed) fail("health monitor declared the lane failed");
  if (!o.quality.empty()) {
    std::printf("RESULT quality drops=%lld holds_ended=%lld markers_in_drop=%lld not_good=%lld "
                "good_mismatch=%lld good_wrong=%lld hold_start=%lld failed_at=%lld "
                "released_at=%lld recovered_at=%lld\n",
                (long long)drops, (long long)holds_ended, (long long)markers_in_drop, (long long)not_good,
                (long long)good_mismatch, (long long)good_wrong, (long long)hold_start,
                (long long)failed_at, (long long)released_at, (long long)recovered_at);
    if (cdr_losses) fail("CDR lock low in %lld beats, so no hold of a CDR-locked lane was tested",
                         (long long)cdr_losses);
    if (good_mismatch) fail("%lld beats with a good state other than the quality hold's",
                            (long long)good_mismatch);
    if (good_wrong) fail("%lld wrong beats left good", (long long)good_wrong);
    if (held) fail("the lane was still in quality hold at the end of the run");
  }
  if (hold_mode) {
    if (drops < static_cast<int64_t>(noise_offsets.size())) {
      fail("%lld quality drops from %zu noise bursts", (long long)drops, noise_offsets.size());
    }
    if (failed_at >= 0) fail("noise bursts failed the lane");
    if (markers_in_drop == 0) fail("no good marker was written while a check fired");
    if (markers_too_soon == 0) fail("no good marker came less than %lld cycles after a drop", (long long)kHoldQuiet);
    // Every hold lasts at most one marker period and the burst
    int64_t bound = static_cast<int64_t>(noise_offsets.size()) *
                    (lane::kMarkerPeriod + o.noise_beats + 64);
    if (not_good > bound) fail("%lld beats not good, more than %lld", (long long)not_good, (long long)bound);
  }
  if (limit_mode) {
    if (hold_start < 0 || failed_at < 0) {
      fail("the lowered error-energy limit did not hold and fail the lane");
    } else if (failed_at - hold_start != static_cast<int64_t>(o.quality_limit)) {
      fail("failed %lld beats after the hold began, expected QUALITY_LIMIT = %u",
           (long long)(failed_at - hold_start), o.quality_limit);
    }
    if (failed_at >= 0 && !timeout_seen) fail("QUALITY_TIMEOUT not set with the failure");
    if (released_at < 0) fail("the hold did not end after the limit was restored");
    if (recovered_at < 0) fail("the lane did not recover after it left the hold");
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->randReset(2);
  Options o = parse(ctx.get());
  run(ctx.get(), o);
  if (failures.model_error(*ctx)) fail(ajr::kModelErrorCheck);
  failures.print();
  if (errors) {
    std::printf("TEST FAILED\n");
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
