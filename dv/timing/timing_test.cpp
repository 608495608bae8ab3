// Timing-loop testbench: one lane's front end, slicer and clock recovery against the channel
// and PHY model, with the lane's phase fed back through the PHY sampling contract.
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_timing_dut.h"
#include "timing_channel.h"
#include "verilated.h"

namespace {

constexpr int kStepFrac = 16;
constexpr int kTapOne = 64;
constexpr int kAlphaDefault = 154;
constexpr int kMaxLockBeats = 30000;
constexpr int kMaxSeededBeats = 3000;
constexpr int kMaxRoundTrip = 5;
constexpr double kMaxRmsUi = 0.02;

struct Options {
  std::string mode = "jitter";
  // Samples per beat of the build, checked against the model
  int p = 160;
  int64_t beats = 20000;
  int64_t settle = 4000;
  int runs = 1;
  double ppm = 200.0;
  std::string channel = "reference";
  double snr_db = 25.0;
  double noise = -1.0;
  double sj_ui_pp = 0.2;
  double sj_hz = 2e6;
  uint64_t seed = 1;
  int kp_shift = 4;
  int ki_shift = 10;
  int lock_thresh = 16;
  int lms_shift = 11;
  double start_phase = 0.11;
  // Start phases spread evenly over [phase_from, phase_to) in UI, when either is given
  bool phase_range = false;
  double phase_from = 0.0;
  double phase_to = 1.0;
  bool seeded = false;
  // S-curve: SNRs to measure at, beats held at each offset and beats skipped after each move
  std::string snr_list;
  int64_t hold = 400;
  int64_t skip = 16;
  // Phase step of the partner in UI, and the beats run after each step
  double step_ui = 0.25;
  int64_t step_beats = 6000;
  // Frequency step of the partner in ppm, phase continuous
  double step_ppm = 100.0;
  // Beats after the frequency step at which F takes it (negative: never), and its sign
  int64_t ff_delay = -1;
  double ff_sign = -1.0;
  std::string sweep;
  bool check_rms = false;
  int64_t lock_limit = 60000;
};

std::string plusarg(VerilatedContext* ctx, const char* name) {
  std::string key = std::string(name) + "=";
  const char* match = ctx->commandArgsPlusMatch(key.c_str());
  if (!match || !*match) return "";
  std::string text(match);
  return text.substr(key.size() + 1);
}

Options parse(VerilatedContext* ctx) {
  Options o;
  std::string v;
  if (!(v = plusarg(ctx, "mode")).empty()) o.mode = v;
  if (!(v = plusarg(ctx, "p")).empty()) o.p = std::stoi(v);
  if (!(v = plusarg(ctx, "snr_list")).empty()) o.snr_list = v;
  if (!(v = plusarg(ctx, "hold")).empty()) o.hold = std::stoll(v);
  if (!(v = plusarg(ctx, "skip")).empty()) o.skip = std::stoll(v);
  if (!(v = plusarg(ctx, "step_ui")).empty()) o.step_ui = std::stod(v);
  if (!(v = plusarg(ctx, "step_beats")).empty()) o.step_beats = std::stoll(v);
  if (!(v = plusarg(ctx, "step_ppm")).empty()) o.step_ppm = std::stod(v);
  if (!(v = plusarg(ctx, "ff_delay")).empty()) o.ff_delay = std::stoll(v);
  if (!(v = plusarg(ctx, "ff_sign")).empty()) o.ff_sign = std::stod(v);
  if (!(v = plusarg(ctx, "beats")).empty()) o.beats = std::stoll(v);
  if (!(v = plusarg(ctx, "settle")).empty()) o.settle = std::stoll(v);
  if (!(v = plusarg(ctx, "runs")).empty()) o.runs = std::stoi(v);
  if (!(v = plusarg(ctx, "ppm")).empty()) o.ppm = std::stod(v);
  if (!(v = plusarg(ctx, "channel")).empty()) o.channel = v;
  if (!(v = plusarg(ctx, "snr")).empty()) o.snr_db = std::stod(v);
  if (!(v = plusarg(ctx, "noise")).empty()) o.noise = std::stod(v);
  if (!(v = plusarg(ctx, "sweep")).empty()) o.sweep = v;
  if (!(v = plusarg(ctx, "check_rms")).empty()) o.check_rms = std::stoi(v) != 0;
  if (!(v = plusarg(ctx, "lock_limit")).empty()) o.lock_limit = std::stoll(v);
  if (!(v = plusarg(ctx, "sj_ui_pp")).empty()) o.sj_ui_pp = std::stod(v);
  if (!(v = plusarg(ctx, "sj_hz")).empty()) o.sj_hz = std::stod(v);
  if (!(v = plusarg(ctx, "seed")).empty()) o.seed = std::stoull(v);
  if (!(v = plusarg(ctx, "kp_shift")).empty()) o.kp_shift = std::stoi(v);
  if (!(v = plusarg(ctx, "ki_shift")).empty()) o.ki_shift = std::stoi(v);
  if (!(v = plusarg(ctx, "lock_thresh")).empty()) o.lock_thresh = std::stoi(v);
  if (!(v = plusarg(ctx, "lms_shift")).empty()) o.lms_shift = std::stoi(v);
  if (!(v = plusarg(ctx, "start_phase")).empty()) o.start_phase = std::stod(v);
  if (!(v = plusarg(ctx, "phase_from")).empty()) {
    o.phase_from = std::stod(v);
    o.phase_range = true;
  }
  if (!(v = plusarg(ctx, "phase_to")).empty()) {
    o.phase_to = std::stod(v);
    o.phase_range = true;
  }
  if (!(v = plusarg(ctx, "seeded")).empty()) o.seeded = std::stoi(v) != 0;
  return o;
}

// Least-squares FFE for the sampled channel against the 1+0.6D target, main tap fixed at 1.0
std::vector<int> design_taps(const std::vector<double>& cursors, int cursor_pre, int taps,
                             int pre) {
  const int span = taps + static_cast<int>(cursors.size()) + 2;
  auto h = [&](int i) {
    int c = i + cursor_pre;
    return (c >= 0 && c < static_cast<int>(cursors.size())) ? cursors[c] : 0.0;
  };
  // Combined response at symbol delay m: sum_j f_j h(m - j + pre)
  std::vector<int> free;
  for (int j = 0; j < taps; j++) {
    if (j != pre) free.push_back(j);
  }
  int n = static_cast<int>(free.size());
  std::vector<std::vector<double>> a(n, std::vector<double>(n + 1, 0.0));
  for (int m = -span; m <= span; m++) {
    double target = (m == 0) ? 1.0 : (m == 1 ? 0.6 : 0.0);
    double fixed = h(m);
    for (int r = 0; r < n; r++) {
      double hr = h(m - free[r] + pre);
      for (int c = 0; c < n; c++) a[r][c] += hr * h(m - free[c] + pre);
      a[r][n] += hr * (target - fixed);
    }
  }
  for (int col = 0; col < n; col++) {
    int best = col;
    for (int r = col + 1; r < n; r++) {
      if (std::fabs(a[r][col]) > std::fabs(a[best][col])) best = r;
    }
    std::swap(a[col], a[best]);
    for (int r = 0; r < n; r++) {
      if (r == col || a[col][col] == 0.0) continue;
      double f = a[r][col] / a[col][col];
      for (int c = col; c <= n; c++) a[r][c] -= f * a[col][c];
    }
  }
  std::vector<int> result(taps, 0);
  result[pre] = kTapOne;
  for (int r = 0; r < n; r++) {
    double value = (a[r][r] != 0.0) ? a[r][n] / a[r][r] : 0.0;
    result[free[r]] = static_cast<int>(std::lround(value * kTapOne));
  }
  return result;
}

class Lane {
 public:
  Lane(VerilatedContext* ctx, const char* name, const timing::ChannelParams& params)
      : dut_(std::make_unique<Vtb_timing_dut>(ctx, name)), channel_(params) {}

  // The coverage counters live in the model, so each lane writes them before
  // its model goes, to a file of its own, and empties the registry
  ~Lane() {
#if VM_COVERAGE
    static int written = 0;
    VerilatedContext* ctx = dut_->contextp();
    std::string file = ctx->coverageFilename();
    if (written++) file += "." + std::to_string(written);
    ctx->coveragep()->write(file);
    ctx->coveragep()->clear();
#endif
  }

  Vtb_timing_dut& dut() { return *dut_; }
  timing::Channel& channel() { return channel_; }
  int p() const { return channel_.params().p; }
  int64_t beat() const { return beat_; }
  double phase() const { return phase_; }
  int code() const { return code_; }
  uint32_t step() const { return step_; }

  // Symbol offset of the mid-beat sample of the word set by this beat's code
  double offset() const {
    double nominal = static_cast<double>(p()) * static_cast<double>(beat_ + 1) + p() / 2.0;
    return channel_.position(nominal + phase_ / 64.0 + shift_ui_) - nominal;
  }

  // Open loop: the PHY holds `phase` codes and ignores the lane's code
  void freeze(double phase) {
    frozen_ = true;
    phase_ = phase;
  }
  void unfreeze() { frozen_ = false; }
  void freeze_here() { frozen_ = true; }

  // Partner phase step: a positive shift makes the lane sample later in the partner's stream
  void shift(double ui) { shift_ui_ += ui; }

  void set_word() {
    for (int i = 0; i < static_cast<int>(sizeof(dut_->adc_data) / sizeof(dut_->adc_data[0]));
         i++) {
      dut_->adc_data[i] = 0;
    }
    for (int k = 0; k < p(); k++) {
      uint32_t bits = static_cast<uint32_t>(word_[k]) & 0x7F;
      int pos = k * 7;
      dut_->adc_data[pos / 32] |= bits << (pos % 32);
      if (pos % 32 > 25) dut_->adc_data[pos / 32 + 1] |= bits >> (32 - pos % 32);
    }
  }

  // One beat: read this beat's code, clock, then form the next word with its phase
  void cycle(double extra_phase = 0.0) {
    dut_->clk = 0;
    dut_->eval();
    int code = dut_->pi_code;
    step_ = dut_->step;
    if (!dut_->rst_n) {
      // The PHY is reset with the block
      phase_ = 0.0;
    } else {
      int move = ((code - code_ + 32) & 63) - 32;
      if (move < -4 || move > 4) code_jumps_++;
      if (move > largest_move_) largest_move_ = move;
      if (-move > largest_move_) largest_move_ = -move;
      if (!frozen_) phase_ += move;
    }
    code_ = code;
    dut_->clk = 1;
    dut_->eval();
    channel_.word(beat_ + 1, phase_ + extra_phase + 64.0 * shift_ui_, word_);
    set_word();
    beat_++;
  }

  void start() {
    channel_.word(0, 0.0, word_);
    set_word();
  }

  int code_jumps() const { return code_jumps_; }
  int largest_move() const { return largest_move_; }
  void clear_largest_move() { largest_move_ = 0; }

 private:
  std::unique_ptr<Vtb_timing_dut> dut_;
  timing::Channel channel_;
  std::vector<int> word_;
  double phase_ = 0.0;
  int code_ = 0;
  uint32_t step_ = 0;
  int64_t beat_ = 0;
  int code_jumps_ = 0;
  int largest_move_ = 0;
  bool frozen_ = false;
  double shift_ui_ = 0.0;
};

// Noise in level units: +noise directly, otherwise from +snr as E[a^2]/sigma^2 with E[a^2] = 5
double noise_rms(const Options& o) {
  if (o.noise >= 0.0) return o.noise;
  return std::sqrt(5.0 / std::pow(10.0, o.snr_db / 10.0));
}

double snr_of(const Options& o) { return 10.0 * std::log10(5.0 / (noise_rms(o) * noise_rms(o))); }

struct Setup {
  timing::ChannelParams params;
  std::vector<int> taps;
  int agc_target = 0;
  int64_t freq = 0;
};

Setup make_setup(const Options& o, int p, int num_taps, int pre, uint64_t seed,
                 double start_phase) {
  Setup s;
  s.params.p = p;
  s.params.ppm = o.ppm;
  s.params.noise_rms = noise_rms(o);
  if (o.channel == "reference") {
    s.params.cursors = timing::kReferenceCursors;
    s.params.pre = timing::kReferencePre;
  } else if (o.channel != "short") {
    std::printf("ERROR: unknown channel %s\n", o.channel.c_str());
    std::exit(1);
  }
  s.params.sj_ui_pp = o.sj_ui_pp;
  s.params.sj_hz = o.sj_hz;
  s.params.seed = seed;
  s.params.start_phase = start_phase;
  s.taps = design_taps(s.params.cursors, s.params.pre, num_taps, pre);
  timing::Channel probe(s.params);
  s.agc_target = static_cast<int>(std::lround(probe.mean_abs(200000) * 16.0));
  // Codes per beat that hold the sampling on the partner's symbols
  double delta = o.ppm * 1e-6;
  double codes = 64.0 * p * (1.0 / (1.0 + delta) - 1.0);
  s.freq = std::llround(codes * (1 << kStepFrac));
  return s;
}

void configure(Lane& lane, const Options& o, const Setup& s) {
  auto& d = lane.dut();
  d.eval();
  if (static_cast<int>(d.build_p) != o.p) {
    std::printf("ERROR: the harness runs P = %d on a build of P = %u\n", o.p, d.build_p);
    std::printf("TEST FAILED\n");
    std::exit(1);
  }
  d.rst_n = 0;
  d.soft_reset = 0;
  d.adc_valid = 1;
  d.fe_gain_trim = 128;
  d.agc_target = s.agc_target;
  d.agc_shift = 4;
  d.train_en = 1;
  d.agc_en = 1;
  d.cdr_en = 1;
  d.lms_en = 0;
  d.level_adapt_en = 0;
  d.lms_shift = o.lms_shift;
  d.kp_shift = o.kp_shift;
  d.ki_shift = o.ki_shift;
  d.lock_thresh = o.lock_thresh;
  d.bank_wr_valid = 0;
  d.bank_commit = 0;
  d.freq = 0;
  d.freq_valid = 0;
  d.common_step = 0;
  d.transfer = 0;
}

// Loads the harness's FFE taps into the shadow and commits them
void load_bank(Lane& lane, const Setup& s) {
  auto& d = lane.dut();
  for (size_t j = 0; j < s.taps.size(); j++) {
    d.bank_wr_valid = 1;
    d.bank_wr_kind = 0;
    d.bank_wr_index = static_cast<uint32_t>(j);
    d.bank_wr_data = static_cast<uint32_t>(s.taps[j]) & 0xFF;
    lane.cycle();
  }
  d.bank_wr_valid = 0;
  d.bank_commit = 1;
  lane.cycle();
  d.bank_commit = 0;
  lane.cycle();
}

void release_reset(Lane& lane, int cycles = 4) {
  lane.dut().rst_n = 0;
  for (int i = 0; i < cycles; i++) lane.cycle();
  lane.dut().rst_n = 1;
}

// Phase tracking statistics against the partner's symbols
struct PhaseStats {
  bool have_ref = false;
  double ref = 0.0;
  int64_t ref_index = 0;
  int64_t slips = 0;
  double sum = 0.0;
  double sum_sq = 0.0;
  int64_t count = 0;

  void add(double offset) {
    if (!have_ref) {
      ref = offset;
      have_ref = true;
    }
    auto index = static_cast<int64_t>(std::lround(offset - ref));
    if (index != ref_index) {
      slips++;
      ref_index = index;
    }
    double error = offset - ref - static_cast<double>(index);
    sum += error;
    sum_sq += error * error;
    count++;
  }
  double mean() const { return count ? sum / count : 0.0; }
  double rms() const {
    if (!count) return 0.0;
    double m = mean();
    return std::sqrt(std::max(0.0, sum_sq / count - m * m));
  }
};

bool failed = false;

double signed_value(uint32_t bits, int width, int frac) {
  int64_t value = bits & ((1ULL << width) - 1);
  if (value >= (1LL << (width - 1))) value -= (1LL << width);
  return static_cast<double>(value) / static_cast<double>(1LL << frac);
}

double integrator_codes(Vtb_timing_dut& d) { return signed_value(d.integrator, 24, kStepFrac); }

void check(bool ok, const char* what) {
  if (!ok) {
    std::printf("ERROR: %s\n", what);
    failed = true;
  }
}

double range_phase(const Options& o, int run) {
  return o.phase_from + (o.phase_to - o.phase_from) * run / o.runs;
}

// Runs until cdr_lock, with a beat watchdog; returns the beat of lock or -1
int64_t wait_lock(Lane& lane, int64_t limit) {
  for (int64_t i = 0; i < limit; i++) {
    lane.cycle();
    if (lane.dut().cdr_lock) return lane.beat();
  }
  return -1;
}

struct JitterResult {
  int64_t lock = -1;
  double rms = 0.0;
  double mean = 0.0;
  int64_t slips = 0;
  int64_t lock_drops = 0;
  int code_jumps = 0;
  bool stable() const { return lock >= 0 && slips == 0 && lock_drops == 0 && code_jumps == 0; }
};

// One tracking run: lock, settle, then the phase error over o.beats beats
JitterResult jitter_run(VerilatedContext* ctx, const Options& o, int run) {
  JitterResult r;
  uint64_t seed = o.seed + run;
  Options local = o;
  local.ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
  Setup s = make_setup(local, o.p, 12, 3, seed, 0.37 * run);
  Lane lane(ctx, "lane", s.params);
  configure(lane, local, s);
  lane.start();
  release_reset(lane);
  load_bank(lane, s);
  r.lock = wait_lock(lane, o.lock_limit);
  if (r.lock >= 0) {
    for (int64_t i = 0; i < o.settle; i++) lane.cycle();
    PhaseStats stats;
    bool locked = true;
    for (int64_t i = 0; i < o.beats; i++) {
      lane.cycle();
      stats.add(lane.offset());
      if (locked && !lane.dut().cdr_lock) r.lock_drops++;
      locked = lane.dut().cdr_lock;
    }
    r.rms = stats.rms();
    r.mean = stats.mean();
    r.slips = stats.slips;
  }
  r.code_jumps = lane.code_jumps();
  std::printf(
      "RESULT jitter run=%d channel=%s K=%u snr_db=%.2f noise=%.3f ppm=%+.0f "
      "sj=%.2fUIpp@%.1fMHz kp=%d ki=%d lock_beat=%lld beats=%lld symbols=%lld rms_ui=%.4f "
      "mean_ui=%+.4f slips=%lld lock_drops=%lld integrator=%.4f codes/beat freq_needed=%.4f\n",
      run, o.channel.c_str(), lane.dut().build_k, snr_of(o), noise_rms(o), local.ppm, o.sj_ui_pp,
      o.sj_hz / 1e6, o.kp_shift, o.ki_shift, static_cast<long long>(r.lock),
      static_cast<long long>(o.beats), static_cast<long long>(o.beats * o.p), r.rms, r.mean,
      static_cast<long long>(r.slips), static_cast<long long>(r.lock_drops),
      integrator_codes(lane.dut()), static_cast<double>(s.freq) / (1 << kStepFrac));
  std::fflush(stdout);
  return r;
}

int run_jitter(VerilatedContext* ctx, const Options& o) {
  double worst = 0.0;
  for (int run = 0; run < o.runs; run++) {
    JitterResult r = jitter_run(ctx, o, run);
    check(r.lock >= 0, "jitter run did not lock");
    check(r.slips == 0, "cycle slip");
    check(r.rms < kMaxRmsUi, "RMS phase error at or above 0.02 UI");
    check(r.lock_drops == 0, "lock dropped while tracking");
    check(r.code_jumps == 0, "code moved more than 4 codes in a beat");
    worst = std::max(worst, r.rms);
  }
  std::printf("RESULT jitter worst_rms_ui=%.4f snr_db=%.2f limit=%.2f\n", worst, snr_of(o),
              kMaxRmsUi);
  return 0;
}

// Loop-gain sweep. Each setting KP:KI is run like a jitter run, and a setting is unstable when
// it does not lock, slips, drops lock or moves the code by more than 4 codes in a beat. The
// first setting is the default, and the one with both gains doubled must still be stable.
int run_sweep(VerilatedContext* ctx, const Options& o) {
  std::vector<std::pair<int, int>> settings;
  size_t start = 0;
  while (start < o.sweep.size()) {
    size_t end = o.sweep.find(',', start);
    if (end == std::string::npos) end = o.sweep.size();
    std::string item = o.sweep.substr(start, end - start);
    size_t colon = item.find(':');
    if (colon == std::string::npos) {
      check(false, "sweep setting is not KP:KI");
      return 1;
    }
    settings.push_back({std::stoi(item.substr(0, colon)), std::stoi(item.substr(colon + 1))});
    start = end + 1;
  }
  if (settings.empty()) {
    check(false, "no sweep settings");
    return 1;
  }
  const int kp0 = settings[0].first;
  const int ki0 = settings[0].second;
  bool doubled_seen = false;
  for (const auto& setting : settings) {
    Options local = o;
    local.kp_shift = setting.first;
    local.ki_shift = setting.second;
    bool stable = true;
    double worst = 0.0;
    for (int run = 0; run < o.runs; run++) {
      JitterResult r = jitter_run(ctx, local, run);
      stable = stable && r.stable();
      worst = std::max(worst, r.rms);
    }
    // Gains relative to the default: each shift step is a factor of two
    double kp_factor = std::pow(2.0, kp0 - setting.first);
    double ki_factor = std::pow(2.0, ki0 - setting.second);
    std::printf("RESULT sweep kp=%d ki=%d kp_gain=%.3gx ki_gain=%.3gx stable=%d worst_rms_ui=%.4f\n",
                setting.first, setting.second, kp_factor, ki_factor, stable ? 1 : 0, worst);
    std::fflush(stdout);
    if (setting == settings[0]) {
      check(stable, "the default gains are not stable");
      check(worst < kMaxRmsUi, "RMS phase error at or above 0.02 UI at the default gains");
    }
    if (setting.first == kp0 - 1 && setting.second == ki0 - 1) {
      doubled_seen = true;
      check(stable, "doubled gains are unstable: margin under a factor of two");
    }
  }
  check(doubled_seen, "the sweep has no setting with both gains doubled");
  return 0;
}

int run_cold(VerilatedContext* ctx, const Options& o) {
  int64_t worst = 0;
  for (int run = 0; run < o.runs; run++) {
    uint64_t seed = o.seed + run;
    Options local = o;
    local.ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
    double start_phase = o.phase_range ? range_phase(o, run) : 0.29 * run + 0.11;
    Setup s = make_setup(local, o.p, 12, 3, seed, start_phase);
    Lane lane(ctx, "lane", s.params);
    configure(lane, local, s);
    lane.start();
    release_reset(lane);
    int64_t start = lane.beat();
    load_bank(lane, s);
    int64_t lock = wait_lock(lane, kMaxLockBeats * 2);
    int64_t lock_beats = lock < 0 ? -1 : lock - start;
    // The lock must be real: no slip afterwards and a settled integrator
    PhaseStats stats;
    int64_t lock_drops = 0;
    double integ_sum = 0.0;
    for (int64_t i = 0; lock >= 0 && i < o.beats; i++) {
      lane.cycle();
      stats.add(lane.offset());
      if (!lane.dut().cdr_lock) lock_drops++;
      integ_sum += integrator_codes(lane.dut());
    }
    double integ = o.beats > 0 ? integ_sum / o.beats : 0.0;
    double needed = static_cast<double>(s.freq) / (1 << kStepFrac);
    std::printf(
        "RESULT cold run=%d channel=%s snr_db=%.2f ppm=%+.0f start_phase=%.3f lock_beats=%lld "
        "slips_after=%lld lock_drops=%lld rms_ui=%.4f integrator=%.4f needed=%.4f\n",
        run, o.channel.c_str(), snr_of(o), local.ppm, start_phase,
        static_cast<long long>(lock_beats), static_cast<long long>(stats.slips),
        static_cast<long long>(lock_drops), stats.rms(), integ, needed);
    check(lock >= 0, "no cold lock");
    check(lock_beats >= 0 && lock_beats <= kMaxLockBeats, "cold lock slower than 30,000 beats");
    check(stats.slips == 0, "slip after lock");
    check(lock_drops == 0, "lock dropped after cold lock");
    check(std::fabs(integ - needed) < 0.1, "mean integrator far from the frequency offset");
    check(lane.code_jumps() == 0, "code moved more than 4 codes in a beat");
    if (lock_beats > worst) worst = lock_beats;

    // Soft reset in mid-traffic: the accumulator keeps moving by the common step only
    auto& d = lane.dut();
    d.common_step = static_cast<int32_t>(s.freq) & 0x3FFFFF;
    lane.cycle();
    d.soft_reset = 1;
    lane.cycle();
    lane.cycle();
    double phase_before = lane.phase();
    const int hold = 200;
    for (int i = 0; i < hold; i++) {
      lane.cycle();
      check(!d.tracking && !d.cdr_lock, "lane tracks during soft reset");
    }
    double moved = lane.phase() - phase_before;
    double expected = static_cast<double>(s.freq) * hold / (1 << kStepFrac);
    std::printf("RESULT soft_reset run=%d moved=%.2f expected=%.2f codes\n", run, moved,
                expected);
    check(std::fabs(moved - expected) <= 1.0, "accumulator did not follow the common step");
    d.soft_reset = 0;
    d.common_step = 0;
    int64_t relock = wait_lock(lane, kMaxLockBeats * 2);
    check(relock >= 0, "no lock after soft reset");

    // Global reset in mid-traffic: the code returns to zero with the PHY
    d.rst_n = 0;
    lane.cycle();
    check(d.pi_code == 0, "code not zero in reset");
    lane.cycle();
    d.rst_n = 1;
    load_bank(lane, s);
    int64_t after = wait_lock(lane, kMaxLockBeats * 2);
    check(after >= 0, "no lock after reset");
    check(lane.code_jumps() == 0, "code moved more than 4 codes in a beat outside reset");
  }
  std::printf("RESULT cold worst_lock_beats=%lld limit=%d\n", static_cast<long long>(worst),
              kMaxLockBeats);
  return 0;
}

// Seeded start: F exact and valid from reset, as for a lane that comes up beside locked ones
void start_seeded(Lane& lane, const Options& o, const Setup& s) {
  configure(lane, o, s);
  auto& d = lane.dut();
  int32_t freq = static_cast<int32_t>(s.freq) & 0x3FFFFF;
  d.freq = freq;
  d.freq_valid = 1;
  d.common_step = freq;
  lane.start();
  release_reset(lane);
  load_bank(lane, s);
}

int run_seeded(VerilatedContext* ctx, const Options& o) {
  int64_t worst = 0;
  for (int run = 0; run < o.runs; run++) {
    uint64_t seed = o.seed + run;
    Options local = o;
    local.ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
    Setup s = make_setup(local, o.p, 12, 3, seed, range_phase(o, run));
    Lane lane(ctx, "lane", s.params);
    start_seeded(lane, local, s);
    auto& d = lane.dut();
    int64_t track_start = -1;
    int64_t lock = -1;
    for (int64_t i = 0; i < 4 * kMaxLockBeats && lock < 0; i++) {
      lane.cycle();
      if (track_start < 0 && d.tracking) track_start = lane.beat();
      if (d.cdr_lock) lock = lane.beat();
    }
    int64_t lock_beats = (lock < 0 || track_start < 0) ? -1 : lock - track_start;
    PhaseStats stats;
    for (int64_t i = 0; lock >= 0 && i < o.beats; i++) {
      lane.cycle();
      stats.add(lane.offset());
    }
    std::printf("RESULT seeded run=%d channel=%s snr_db=%.2f ppm=%+.0f start_phase=%.3f "
                "lock_beats=%lld slips_after=%lld rms_ui=%.4f integrator=%.4f\n",
                run, o.channel.c_str(), snr_of(o), local.ppm, s.params.start_phase, static_cast<long long>(lock_beats),
                static_cast<long long>(stats.slips), stats.rms(),
                integrator_codes(d));
    check(lock_beats >= 0, "no seeded lock");
    check(lock_beats <= kMaxSeededBeats, "seeded lock slower than 3,000 beats");
    check(stats.slips == 0, "slip after seeded lock");
    check(lane.code_jumps() == 0, "code moved more than 4 codes in a beat");
    if (lock_beats > worst) worst = lock_beats;
  }
  std::printf("RESULT seeded worst_lock_beats=%lld limit=%d\n", static_cast<long long>(worst),
              kMaxSeededBeats);
  return 0;
}

// Tap j of the active bank
int active_tap(Vtb_timing_dut& d, int j) {
  uint32_t word = d.active_taps[j / 4];
  return static_cast<int8_t>((word >> (8 * (j % 4))) & 0xFF);
}

// Long run with tap and level LMS on through the training sequence. From the first beat of
// the TRACK state the sampling phase is averaged over blocks of 1,000 beats and every tap is
// watched. The bounds are the specification's: each block mean within 0.05 UI of the first
// one, the held first pre-cursor and the main tap never moving, and every adapted tap within
// 8 LSB of its value at the start of TRACK. With +check_rms=1 the RMS phase error must also
// meet the jitter target.
int run_lms(VerilatedContext* ctx, const Options& o) {
  constexpr int kTrainTrack = 4;
  constexpr int kBlock = 1000;
  constexpr double kMaxPhaseWander = 0.05;
  constexpr int kMaxTapWander = 8;
  constexpr int kTaps = 12;
  constexpr int kPre = 3;
  for (int run = 0; run < o.runs; run++) {
    Options local = o;
    local.ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
    Setup s = make_setup(local, o.p, kTaps, kPre, o.seed + run, 0.23 * run + 0.05);
    Lane lane(ctx, "lane", s.params);
    configure(lane, local, s);
    auto& d = lane.dut();
    d.lms_en = 1;
    d.level_adapt_en = 1;
    lane.start();
    release_reset(lane);
    load_bank(lane, s);
    int64_t track = -1;
    for (int64_t i = 0; i < 4 * kMaxLockBeats && track < 0; i++) {
      lane.cycle();
      if (d.train_state == kTrainTrack) track = lane.beat();
    }
    if (track < 0) {
      std::printf("run %d: training never reached TRACK\n", run);
      check(false, "no TRACK state");
      continue;
    }
    std::vector<int> start_taps(kTaps);
    std::vector<int> low(kTaps);
    std::vector<int> high(kTaps);
    for (int j = 0; j < kTaps; j++) start_taps[j] = low[j] = high[j] = active_tap(d, j);
    PhaseStats stats;
    double first_block = 0.0;
    double block_sum = 0.0;
    double block_square = 0.0;
    double block_total = 0.0;
    double block_low = 0.0;
    double block_high = 0.0;
    int64_t blocks = 0;
    int64_t lock_drops = 0;
    bool held_moved = false;
    for (int64_t i = 0; i < o.beats; i++) {
      lane.cycle();
      double offset = lane.offset();
      stats.add(offset);
      if (!d.cdr_lock) lock_drops++;
      block_sum += offset - stats.ref;
      if ((i + 1) % kBlock == 0) {
        double mean = block_sum / kBlock;
        if (blocks == 0) first_block = mean;
        block_total += mean;
        block_square += mean * mean;
        block_low = std::min(block_low, mean - first_block);
        block_high = std::max(block_high, mean - first_block);
        block_sum = 0.0;
        blocks++;
      }
      for (int j = 0; j < kTaps; j++) {
        int tap = active_tap(d, j);
        low[j] = std::min(low[j], tap);
        high[j] = std::max(high[j], tap);
      }
      if (active_tap(d, kPre - 1) != s.taps[kPre - 1] || active_tap(d, kPre) != 64) {
        held_moved = true;
      }
    }
    double block_mean = blocks ? block_total / blocks : 0.0;
    double block_rms =
        blocks ? std::sqrt(std::max(0.0, block_square / blocks - block_mean * block_mean)) : 0.0;
    int tap_wander = 0;
    std::string taps_text;
    for (int j = 0; j < kTaps; j++) {
      tap_wander = std::max(tap_wander, std::max(high[j] - start_taps[j], start_taps[j] - low[j]));
      taps_text += " " + std::to_string(j) + ":" + std::to_string(start_taps[j]) + "[" +
                   std::to_string(low[j]) + "," + std::to_string(high[j]) + "]";
    }
    std::printf(
        "RESULT lms run=%d channel=%s K=%u snr_db=%.2f ppm=%+.0f lms_shift=%d track_beat=%lld "
        "beats=%lld symbols=%lld rms_ui=%.4f slips=%lld lock_drops=%lld phase_block_low=%+.4f "
        "phase_block_high=%+.4f phase_block_rms=%.4f tap_wander=%d held_moved=%d\n",
        run, o.channel.c_str(), d.build_k, snr_of(o), local.ppm, o.lms_shift,
        static_cast<long long>(track), static_cast<long long>(o.beats),
        static_cast<long long>(o.beats * o.p), stats.rms(), static_cast<long long>(stats.slips),
        static_cast<long long>(lock_drops), block_low, block_high, block_rms, tap_wander, held_moved ? 1 : 0);
    std::printf("RESULT lms run=%d taps start[low,high]:%s loaded:", run, taps_text.c_str());
    for (int j = 0; j < kTaps; j++) std::printf(" %d", s.taps[j]);
    std::printf("\n");
    std::fflush(stdout);
    check(blocks > 0, "no complete phase block");
    check(stats.slips == 0, "cycle slip with LMS on");
    check(lock_drops == 0, "lock dropped with LMS on");
    check(block_high - block_low <= 2 * kMaxPhaseWander && block_low >= -kMaxPhaseWander &&
              block_high <= kMaxPhaseWander,
          "sampling phase wandered more than 0.05 UI");
    check(!held_moved, "held first pre-cursor or main tap moved");
    check(tap_wander <= kMaxTapWander, "an adapted tap wandered more than 8 LSB");
    if (o.check_rms) check(stats.rms() < kMaxRmsUi, "RMS phase error at or above 0.02 UI with LMS on");
    check(lane.code_jumps() == 0, "code moved more than 4 codes in a beat");
  }
  return 0;
}

// Two identical lanes; the PHY of the second one adds a phase step to the code that leaves in
// beat b0. The first code that differs between them is the loop's first response.
int run_round_trip(VerilatedContext* ctx, const Options& o) {
  int worst = 0;
  for (int run = 0; run < o.runs; run++) {
    Setup s = make_setup(o, o.p, 12, 3, o.seed + run, 0.2);
    Lane a(ctx, "a", s.params);
    Lane b(ctx, "b", s.params);
    Lane* lanes[2] = {&a, &b};
    for (Lane* l : lanes) {
      configure(*l, o, s);
      l->start();
      release_reset(*l);
      load_bank(*l, s);
    }
    int64_t lock = -1;
    for (int64_t i = 0; i < 2 * kMaxLockBeats && lock < 0; i++) {
      a.cycle();
      b.cycle();
      check(a.code() == b.code(), "identical lanes diverged before the step");
      if (a.dut().cdr_lock) lock = a.beat();
    }
    check(lock >= 0, "round-trip lanes did not lock");
    for (int i = 0; i < 1000 + 37 * run; i++) {
      a.cycle();
      b.cycle();
      check(a.code() == b.code(), "identical lanes diverged before the step");
    }
    // The code read in this cycle leaves in beat b0. The step output moves with the phase
    // accumulator, so its first difference is the first response even where the integer code
    // only follows a beat later.
    const double step_codes = (run % 2 == 0) ? 4.0 : -4.0;
    int64_t b0 = a.beat();
    int response = -1;
    int code_response = -1;
    for (int i = 0; i < 20 && (response < 0 || code_response < 0); i++) {
      a.cycle();
      b.cycle(step_codes);
      int beat = static_cast<int>(a.beat() - 1 - b0);
      if (response < 0 && a.step() != b.step()) {
        response = beat;
        double gain = (signed_value(b.step(), 22, kStepFrac) -
                       signed_value(a.step(), 22, kStepFrac)) / step_codes;
        std::printf("proportional gain seen at the response: %.4f codes per code\n", gain);
      }
      if (code_response < 0 && a.code() != b.code()) code_response = beat;
    }
    std::printf("first integer code difference after %d beats\n", code_response);
    std::printf("RESULT round_trip run=%d step=%+.0f codes beats=%d limit=%d\n", run, step_codes,
                response, kMaxRoundTrip);
    check(response > 0, "no response to the phase step");
    check(response <= kMaxRoundTrip, "round trip longer than 5 beats");
    if (response > worst) worst = response;
  }
  std::printf("RESULT round_trip worst=%d\n", worst);
  return 0;
}

// Seeded start, then the beat of lock or -1
int64_t seeded_lock(Lane& lane, const Options& o, const Setup& s) {
  start_seeded(lane, o, s);
  return wait_lock(lane, 4 * kMaxLockBeats);
}

std::vector<double> number_list(const std::string& text, double fallback) {
  std::vector<double> values;
  size_t start = 0;
  while (start < text.size()) {
    size_t end = text.find(',', start);
    if (end == std::string::npos) end = text.size();
    values.push_back(std::stod(text.substr(start, end - start)));
    start = end + 1;
  }
  if (values.empty()) values.push_back(fallback);
  return values;
}

// Zero crossing between offsets a and b with detector means pa and pb, in codes
double crossing(int a, double pa, int b, double pb) {
  if (pa == pb) return 0.5 * (a + b);
  return a + (b - a) * pa / (pa - pb);
}

// Detector S-curve. The lane locks at 0 ppm without jitter, and the PHY phase at lock is the
// lock point. The loop is then opened: the PHY holds the lock point plus each offset from -32
// to +31 codes in turn, and the bench's own detector sum is averaged over +hold beats at each,
// after +skip beats for the pipeline. A positive offset samples later. The loop is restoring
// where the mean is positive on the early side and negative on the late side, and the stable
// range runs from the first reversal on each side of the lock point.
int run_scurve(VerilatedContext* ctx, const Options& o) {
  for (double snr : number_list(o.snr_list, o.snr_db)) {
    Options local = o;
    local.snr_db = snr;
    local.noise = -1.0;
    local.ppm = 0.0;
    local.sj_ui_pp = 0.0;
    Setup s = make_setup(local, o.p, 12, 3, o.seed, o.start_phase);
    Lane lane(ctx, "lane", s.params);
    auto& d = lane.dut();
    int64_t lock = seeded_lock(lane, local, s);
    check(lock >= 0, "S-curve lane did not lock");
    if (lock < 0) continue;
    for (int64_t i = 0; i < o.settle; i++) lane.cycle();

    // Lock point: mean PHY phase, and the mean sampling position against the main cursor
    const int kLockBeats = 2000;
    double phase_sum = 0.0;
    double position_sum = 0.0;
    double closed_sum = 0.0;
    int64_t closed_count = 0;
    for (int i = 0; i < kLockBeats; i++) {
      lane.cycle();
      phase_sum += lane.phase();
      double offset = lane.offset();
      position_sum += offset - std::floor(offset + 0.5);
      if (d.pd_sum_valid) {
        closed_sum += static_cast<int32_t>(d.pd_sum);
        closed_count++;
      }
    }
    const double lock_phase = phase_sum / kLockBeats;
    const double lock_ui = position_sum / kLockBeats;
    const double per16 = 16.0 / d.build_k;
    // Proportional step per unit of the mean, at the run's KP, in codes per beat
    const double pull_scale = per16 * std::pow(2.0, 12 - std::min(o.kp_shift, 7)) / (1 << kStepFrac);

    std::vector<double> mean(64, 0.0);
    for (int index = 0; index < 64; index++) {
      int offset = index - 32;
      lane.freeze(lock_phase + offset);
      for (int64_t i = 0; i < o.skip; i++) lane.cycle();
      double sum = 0.0;
      double post = 0.0;
      int64_t count = 0;
      for (int64_t i = 0; i < o.hold; i++) {
        lane.cycle();
        if (d.pd_sum_valid) {
          sum += static_cast<int32_t>(d.pd_sum);
          post += static_cast<int32_t>(d.pd_post);
          count++;
        }
      }
      check(count > 0, "no detector output at an S-curve offset");
      double scale = count ? per16 / static_cast<double>(count) : 0.0;
      mean[index] = sum * scale;
      std::printf("RESULT scurve_point p=%d K=%u snr_db=%.2f offset_codes=%+d offset_ui=%+.4f "
                  "pd_per16=%+.2f post_per16=%+.2f pre_per16=%+.2f pull_codes=%+.4f%s\n",
                  o.p, d.build_k, snr_of(local), offset, offset / 64.0, mean[index], post * scale,
                  (sum - post) * scale, mean[index] * pull_scale, offset == 0 ? " lock_point" : "");
    }
    lane.unfreeze();

    // First reversal on each side of the lock point, interpolated, or the edge of the UI
    auto at = [&](int offset) { return mean[offset + 32]; };
    double early = -32.0;
    for (int offset = -1; offset > -32; offset--) {
      if (at(offset) <= 0.0) {
        early = crossing(offset, at(offset), offset + 1, at(offset + 1));
        break;
      }
    }
    double late = 31.0;
    for (int offset = 1; offset < 32; offset++) {
      if (at(offset) >= 0.0) {
        late = crossing(offset - 1, at(offset - 1), offset, at(offset));
        break;
      }
    }
    double zero = crossing(-1, at(-1), 1, at(1));
    double peak_early = 0.0;
    double peak_late = 0.0;
    for (int offset = -32; offset < 32; offset++) {
      if (offset < 0) peak_early = std::max(peak_early, at(offset));
      if (offset > 0) peak_late = std::min(peak_late, at(offset));
    }
    std::printf(
        "RESULT scurve p=%d K=%u snr_db=%.2f lock_beats=%lld lock_point_ui=%+.4f "
        "closed_loop_pd_per16=%+.2f zero_codes=%+.2f early_edge_codes=%+.2f late_edge_codes=%+.2f "
        "early_edge_ui=%+.4f late_edge_ui=%+.4f range_ui=%.4f centre_ui=%+.4f peak_early=%+.1f "
        "peak_late=%+.1f\n",
        o.p, d.build_k, snr_of(local), static_cast<long long>(lock), lock_ui,
        closed_count ? per16 * closed_sum / static_cast<double>(closed_count) : 0.0, zero, early,
        late, early / 64.0, late / 64.0, (late - early) / 64.0, 0.5 * (early + late) / 64.0,
        peak_early, peak_late);
    std::fflush(stdout);
    // The range itself is printed, and the step tests hold the loop to it
    check(at(-2) > 0.0 && at(2) < 0.0, "detector not restoring next to the lock point");
    check(early < -2.0 && late > 2.0, "no stable range around the lock point");
  }
  return 0;
}

// Quarter-UI phase step. A lane locks with F exact (+ppm and -ppm in turn, the jitter of the
// jitter runs), then the partner's phase steps by +step_ui and, step_beats later, back. The lane
// must hold CDR lock and slip no symbol throughout, and return to its sampling position.
int run_step(VerilatedContext* ctx, const Options& o) {
  constexpr int kAverage = 64;
  for (int run = 0; run < o.runs; run++) {
    Options local = o;
    local.ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
    Setup s = make_setup(local, o.p, 12, 3, o.seed + run, 0.37 * run + 0.05);
    Lane lane(ctx, "lane", s.params);
    auto& d = lane.dut();
    int64_t lock = seeded_lock(lane, local, s);
    check(lock >= 0, "step lane did not lock");
    if (lock < 0) continue;
    for (int64_t i = 0; i < o.settle + 97 * run; i++) lane.cycle();

    // The reference is the mean position before the step, so that the jitter of a single beat
    // does not move the slip threshold
    double before = 0.0;
    for (int i = 0; i < 2000; i++) {
      lane.cycle();
      before += lane.offset();
    }
    before /= 2000.0;
    PhaseStats stats;
    stats.have_ref = true;
    stats.ref = before;
    int64_t lock_drops = d.cdr_lock ? 0 : 1;
    bool locked = d.cdr_lock;
    auto beat = [&]() {
      lane.cycle();
      stats.add(lane.offset());
      if (locked && !d.cdr_lock) lock_drops++;
      locked = d.cdr_lock;
    };
    lane.clear_largest_move();

    const double steps[2] = {o.step_ui, -o.step_ui};
    for (int which = 0; which < 2; which++) {
      int64_t drops_before = lock_drops;
      int64_t slips_before = stats.slips;
      lane.shift(steps[which]);
      double peak = 0.0;
      int64_t recovered = -1;
      double window = 0.0;
      std::vector<double> recent(kAverage, 0.0);
      double tail = 0.0;
      for (int64_t i = 0; i < o.step_beats; i++) {
        beat();
        double error = lane.offset() - before;
        if (std::fabs(error) > std::fabs(peak)) peak = error;
        window += error - recent[i % kAverage];
        recent[i % kAverage] = error;
        if (recovered < 0 && i >= kAverage && std::fabs(window / kAverage) < 0.03) recovered = i;
        if (i >= o.step_beats - 1000) tail += error;
      }
      tail /= 1000.0;
      std::printf("RESULT step run=%d p=%d K=%u snr_db=%.2f ppm=%+.0f step_ui=%+.2f lock_beat=%lld "
                  "peak_error_ui=%+.4f recovered_beats=%lld final_error_ui=%+.4f lock_drops=%lld "
                  "slips=%lld largest_move=%d integrator=%.4f\n",
                  run, o.p, d.build_k, snr_of(local), local.ppm, steps[which],
                  static_cast<long long>(lock), peak, static_cast<long long>(recovered), tail,
                  static_cast<long long>(lock_drops - drops_before),
                  static_cast<long long>(stats.slips - slips_before), lane.largest_move(),
                  integrator_codes(d));
      std::fflush(stdout);
      lane.clear_largest_move();
      check(lock_drops == drops_before, "CDR lock dropped on a phase step");
      check(stats.slips == slips_before, "cycle slip on a phase step");
      check(std::fabs(tail) < 0.05, "lane did not return to its sampling position after the step");
    }
    check(lane.code_jumps() == 0, "code moved more than 4 codes in a beat");
  }
  return 0;
}

// Model of two checks of the quality monitor at K = 32, from the lane's slicer errors. The
// closed-eye ratio (mean square of the last two beats against the lane's 256-beat average) fires
// at 5 with the default threshold, and the error energy per error over eight beats at 48.
struct CheckModel {
  double average = 0.0;
  bool primed = false;
  std::vector<double> squares = std::vector<double>(8, 0.0);
  std::vector<double> clipped = std::vector<double>(8, 0.0);
  int64_t count = 0;
  double peak_ratio = 0.0;
  double peak_energy = 0.0;
  int k = 32;

  void add(double square, double clip, bool watch) {
    squares[count % 8] = square;
    clipped[count % 8] = clip;
    count++;
    double window = squares[(count - 1) % 8] + squares[(count + 6) % 8];
    double floor_avg = std::max(average, 8.0 * k);
    double ratio = window / (2.0 * floor_avg);
    double energy = 0.0;
    for (double c : clipped) energy += c;
    energy /= 8.0 * 2 * k;
    if (watch) {
      peak_ratio = std::max(peak_ratio, ratio);
      peak_energy = std::max(peak_energy, energy);
    }
    if (!primed) {
      average = square;
      primed = true;
    } else {
      average += (square - average) / 256.0;
    }
  }
};

// Frequency step of the partner, phase continuous, measured by hand. A locked lane sees its
// sampling position move by step_ppm of a beat in every beat from the step on. With
// +ff_delay=L the bench moves F by the exact step before beat L of the ramp, which bounds what a
// common frequency path with that delay could do.
int run_freq_step(VerilatedContext* ctx, const Options& o) {
  for (int run = 0; run < o.runs; run++) {
    Options local = o;
    local.ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
    Setup s = make_setup(local, o.p, 12, 3, o.seed + run, 0.37 * run + 0.05);
    Lane lane(ctx, "lane", s.params);
    auto& d = lane.dut();
    int64_t lock = seeded_lock(lane, local, s);
    check(lock >= 0, "step lane did not lock");
    if (lock < 0) continue;
    for (int64_t i = 0; i < o.settle + 97 * run; i++) lane.cycle();
    double before = 0.0;
    for (int i = 0; i < 2000; i++) {
      lane.cycle();
      before += lane.offset();
    }
    before /= 2000.0;
    CheckModel checks;
    checks.k = static_cast<int>(d.build_k);
    double quiet_sq = 0.0;
    for (int i = 0; i < 1000; i++) {
      lane.cycle();
      checks.add(d.err_square, d.err_clipped, true);
      double e = lane.offset() - before;
      quiet_sq += e * e;
    }
    double quiet_rms = std::sqrt(quiet_sq / 1000.0);
    double quiet_ratio = checks.peak_ratio;
    double quiet_energy = checks.peak_energy;
    checks.peak_ratio = 0.0;
    checks.peak_energy = 0.0;
    const double ramp = o.step_ppm * 1e-6 * o.p;
    double peak = 0.0;
    int64_t peak_at = 0;
    std::string trace;
    for (int64_t i = 0; i < o.step_beats; i++) {
      lane.shift(ramp);
      if (i == o.ff_delay) {
        int32_t moved = static_cast<int32_t>(std::llround(
            signed_value(d.freq, 22, 0) + o.ff_sign * 64.0 * ramp * (1 << kStepFrac)));
        d.freq = moved & 0x3FFFFF;
        d.common_step = d.freq;
      }
      lane.cycle();
      checks.add(d.err_square, d.err_clipped, i < 200);
      double error = lane.offset() - before;
      error -= std::floor(error + 0.5);
      if (std::fabs(error) > std::fabs(peak)) {
        peak = error;
        peak_at = i;
      }
      if (i < 60) {
        char text[32];
        std::snprintf(text, sizeof text, " %+.3f", error);
        trace += text;
      }
    }
    std::printf("RESULT freq_step run=%d ppm=%+.0f step_ppm=%+.0f snr=%.2f peak_error_ui=%+.4f "
                "peak_beat=%lld lock=%d quiet_rms_ui=%.4f closed_ratio=%.2f (quiet %.2f) "
                "energy=%.1f (quiet %.1f) trace:%s\n",
                run, local.ppm, o.step_ppm, snr_of(local), peak, static_cast<long long>(peak_at),
                d.cdr_lock, quiet_rms, checks.peak_ratio, quiet_ratio, checks.peak_energy,
                quiet_energy, trace.c_str());
    std::fflush(stdout);
  }
  return 0;
}

// Prints the loop state every few beats, for tuning by hand
int run_trace(VerilatedContext* ctx, const Options& o) {
  Setup s = make_setup(o, o.p, 12, 3, o.seed, o.start_phase);
  Lane lane(ctx, "lane", s.params);
  configure(lane, o, s);
  auto& d = lane.dut();
  if (o.seeded) {
    d.freq = static_cast<int32_t>(s.freq) & 0x3FFFFF;
    d.freq_valid = 1;
    d.common_step = d.freq;
  }
  lane.start();
  release_reset(lane);
  load_bank(lane, s);
  for (int64_t i = 0; i < o.beats; i++) {
    lane.cycle();
    if (i % o.settle == 0) {
      std::printf("beat=%lld offset=%+.3f code=%d step=%+.3f integ=%+.4f track=%d lock=%d "
                  "train=%d gain=%d settled=%d\n",
                  static_cast<long long>(lane.beat()), lane.offset(), lane.code(),
                  signed_value(d.step, 22, kStepFrac), integrator_codes(d), d.tracking,
                  d.cdr_lock, d.train_state, d.agc_gain, d.agc_settled);
    }
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  Options o = parse(ctx.get());
  std::printf("timing: mode=%s seed=%llu\n", o.mode.c_str(),
              static_cast<unsigned long long>(o.seed));
  if (o.mode == "jitter") {
    run_jitter(ctx.get(), o);
  } else if (o.mode == "sweep") {
    run_sweep(ctx.get(), o);
  } else if (o.mode == "lms") {
    run_lms(ctx.get(), o);
  } else if (o.mode == "cold") {
    run_cold(ctx.get(), o);
  } else if (o.mode == "seeded") {
    run_seeded(ctx.get(), o);
  } else if (o.mode == "trace") {
    run_trace(ctx.get(), o);
    check(false, "trace is not a test");
  } else if (o.mode == "round_trip") {
    run_round_trip(ctx.get(), o);
  } else if (o.mode == "scurve") {
    run_scurve(ctx.get(), o);
  } else if (o.mode == "step") {
    run_step(ctx.get(), o);
  } else if (o.mode == "freq_step") {
    run_freq_step(ctx.get(), o);
    check(false, "freq_step is a measurement, not a test");
  } else {
    check(false, "unknown mode");
  }
  if (failed || ctx->gotError()) {
    std::printf("TEST FAILED\n");
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
