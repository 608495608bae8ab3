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
  int64_t beats = 20000;
  int64_t settle = 4000;
  int runs = 1;
  double ppm = 200.0;
  double noise = 0.15;
  double sj_ui_pp = 0.2;
  double sj_hz = 2e6;
  uint64_t seed = 1;
  int kp_shift = 4;
  int ki_shift = 10;
  int lock_thresh = 16;
  double start_phase = 0.11;
  bool seeded = false;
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
  if (!(v = plusarg(ctx, "beats")).empty()) o.beats = std::stoll(v);
  if (!(v = plusarg(ctx, "settle")).empty()) o.settle = std::stoll(v);
  if (!(v = plusarg(ctx, "runs")).empty()) o.runs = std::stoi(v);
  if (!(v = plusarg(ctx, "ppm")).empty()) o.ppm = std::stod(v);
  if (!(v = plusarg(ctx, "noise")).empty()) o.noise = std::stod(v);
  if (!(v = plusarg(ctx, "sj_ui_pp")).empty()) o.sj_ui_pp = std::stod(v);
  if (!(v = plusarg(ctx, "sj_hz")).empty()) o.sj_hz = std::stod(v);
  if (!(v = plusarg(ctx, "seed")).empty()) o.seed = std::stoull(v);
  if (!(v = plusarg(ctx, "kp_shift")).empty()) o.kp_shift = std::stoi(v);
  if (!(v = plusarg(ctx, "ki_shift")).empty()) o.ki_shift = std::stoi(v);
  if (!(v = plusarg(ctx, "lock_thresh")).empty()) o.lock_thresh = std::stoi(v);
  if (!(v = plusarg(ctx, "start_phase")).empty()) o.start_phase = std::stod(v);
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
    return channel_.position(nominal + phase_ / 64.0) - nominal;
  }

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
      phase_ += move;
    }
    code_ = code;
    dut_->clk = 1;
    dut_->eval();
    channel_.word(beat_ + 1, phase_ + extra_phase, word_);
    set_word();
    beat_++;
  }

  void start() {
    channel_.word(0, 0.0, word_);
    set_word();
  }

  int code_jumps() const { return code_jumps_; }

 private:
  std::unique_ptr<Vtb_timing_dut> dut_;
  timing::Channel channel_;
  std::vector<int> word_;
  double phase_ = 0.0;
  int code_ = 0;
  uint32_t step_ = 0;
  int64_t beat_ = 0;
  int code_jumps_ = 0;
};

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
  s.params.noise_rms = o.noise;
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

// Runs until cdr_lock, with a beat watchdog; returns the beat of lock or -1
int64_t wait_lock(Lane& lane, int64_t limit) {
  for (int64_t i = 0; i < limit; i++) {
    lane.cycle();
    if (lane.dut().cdr_lock) return lane.beat();
  }
  return -1;
}

int run_jitter(VerilatedContext* ctx, const Options& o) {
  for (int run = 0; run < o.runs; run++) {
    uint64_t seed = o.seed + run;
    double ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
    Options local = o;
    local.ppm = ppm;
    Setup s = make_setup(local, 160, 12, 3, seed, 0.37 * run);
    Lane lane(ctx, "lane", s.params);
    lane.dut().eval();
    if (lane.dut().build_p != 160) {
      check(false, "harness expects P = 160");
      return 1;
    }
    configure(lane, local, s);
    lane.start();
    release_reset(lane);
    load_bank(lane, s);
    int64_t lock = wait_lock(lane, kMaxLockBeats * 2);
    if (lock < 0) {
      std::printf("run %d: no lock within %d beats\n", run, kMaxLockBeats * 2);
      check(false, "jitter run did not lock");
      continue;
    }
    for (int64_t i = 0; i < o.settle; i++) lane.cycle();
    PhaseStats stats;
    int64_t lock_drops = 0;
    bool locked = true;
    for (int64_t i = 0; i < o.beats; i++) {
      lane.cycle();
      stats.add(lane.offset());
      if (locked && !lane.dut().cdr_lock) lock_drops++;
      locked = lane.dut().cdr_lock;
    }
    std::printf(
        "RESULT jitter run=%d ppm=%+.0f sj=%.2fUIpp@%.1fMHz noise=%.3f lock_beat=%lld "
        "beats=%lld symbols=%lld rms_ui=%.4f mean_ui=%+.4f slips=%lld lock_drops=%lld "
        "integrator=%.4f codes/beat freq_needed=%.4f\n",
        run, ppm, o.sj_ui_pp, o.sj_hz / 1e6, o.noise, static_cast<long long>(lock),
        static_cast<long long>(o.beats), static_cast<long long>(o.beats * 160), stats.rms(),
        stats.mean(), static_cast<long long>(stats.slips), static_cast<long long>(lock_drops),
        integrator_codes(lane.dut()),
        static_cast<double>(s.freq) / (1 << kStepFrac));
    check(stats.slips == 0, "cycle slip");
    check(stats.rms() < kMaxRmsUi, "RMS phase error at or above 0.02 UI");
    check(lock_drops == 0, "lock dropped while tracking");
    check(lane.code_jumps() == 0, "code moved more than 4 codes in a beat");
  }
  return 0;
}

int run_cold(VerilatedContext* ctx, const Options& o) {
  int64_t worst = 0;
  for (int run = 0; run < o.runs; run++) {
    uint64_t seed = o.seed + run;
    Options local = o;
    local.ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
    Setup s = make_setup(local, 160, 12, 3, seed, 0.29 * run + 0.11);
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
        "RESULT cold run=%d ppm=%+.0f lock_beats=%lld slips_after=%lld lock_drops=%lld "
        "rms_ui=%.4f integrator=%.4f needed=%.4f\n",
        run, local.ppm, static_cast<long long>(lock_beats), static_cast<long long>(stats.slips),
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

int run_seeded(VerilatedContext* ctx, const Options& o) {
  int64_t worst = 0;
  for (int run = 0; run < o.runs; run++) {
    uint64_t seed = o.seed + run;
    Options local = o;
    local.ppm = (run % 2 == 0) ? o.ppm : -o.ppm;
    Setup s = make_setup(local, 160, 12, 3, seed, static_cast<double>(run) / o.runs);
    Lane lane(ctx, "lane", s.params);
    configure(lane, local, s);
    auto& d = lane.dut();
    int32_t freq = static_cast<int32_t>(s.freq) & 0x3FFFFF;
    d.freq = freq;
    d.freq_valid = 1;
    d.common_step = freq;
    lane.start();
    release_reset(lane);
    load_bank(lane, s);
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
    std::printf("RESULT seeded run=%d ppm=%+.0f start_phase=%.3f lock_beats=%lld slips_after=%lld "
                "rms_ui=%.4f integrator=%.4f\n",
                run, local.ppm, s.params.start_phase, static_cast<long long>(lock_beats),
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

// Two identical lanes; the PHY of the second one adds a phase step to the code that leaves in
// beat b0. The first code that differs between them is the loop's first response.
int run_round_trip(VerilatedContext* ctx, const Options& o) {
  int worst = 0;
  for (int run = 0; run < o.runs; run++) {
    Setup s = make_setup(o, 160, 12, 3, o.seed + run, 0.2);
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

// Prints the loop state every few beats, for tuning by hand
int run_trace(VerilatedContext* ctx, const Options& o) {
  Setup s = make_setup(o, 160, 12, 3, o.seed, o.start_phase);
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
  } else if (o.mode == "cold") {
    run_cold(ctx.get(), o);
  } else if (o.mode == "seeded") {
    run_seeded(ctx.get(), o);
  } else if (o.mode == "trace") {
    run_trace(ctx.get(), o);
    check(false, "trace is not a test");
  } else if (o.mode == "round_trip") {
    run_round_trip(ctx.get(), o);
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
