// Transaction-level model of the link partner, channel, PHY and receiver
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace ajr {

// Build configuration, as ajr_pkg::ajr_cfg_t
struct BuildConfig {
  int lanes = 8;
  int p = 160;
  int taps = 12;
  int pre = 3;
  int k = 16;
  int mlse_block = 16;
  int mlse_overlap = 8;
  int marker_period = 4096;
  int skew_beats = 64;
  int skew_margin = 8;
  int dmin = 16;
  int deskew_depth = 256;

  int phys() const { return lanes + 1; }
  int window_half() const { return skew_beats + skew_margin; }
};

BuildConfig shipped_build();
BuildConfig small_build(int lanes, int p, int taps);

// Symbols and marker fields
constexpr uint32_t kMarkerSync = 0xF9A;
constexpr int kMarkerHeaderSymbols = 32;
constexpr uint8_t kIdleLaneId = 0xF;
constexpr uint8_t kSymM3 = 0, kSymM1 = 1, kSymP1 = 3, kSymP3 = 2;

int symbol_level(uint8_t bits);
uint8_t marker_crc(uint8_t lane_id, uint8_t sequence);
void marker_block(uint8_t lane_id, uint8_t sequence, int p, uint8_t* out);

// PRBS31, x^31 + x^28 + 1, two bits per symbol, first bit in the MSB
class Prbs31 {
 public:
  explicit Prbs31(uint32_t seed);
  int bit();
  uint8_t symbol();

 private:
  uint32_t state_;
};

// Link partner: one PRBS stream per logical lane plus an idle stream, each
// sent on the physical lanes that the partner's own map assigns to it.
class Partner {
 public:
  static constexpr int kHistoryBeats = 8192;

  Partner(const BuildConfig& cfg, uint64_t seed, int64_t first_marker_beat = 100,
          uint8_t first_sequence = 0);

  // Physical lane phys carries logical lane `logical` from tx beat `from_beat`
  // on (-1 sends the idle stream with lane ID 0xF).
  void send(int phys, int logical, int64_t from_beat);
  int sending(int phys, int64_t beat) const;
  // Flips header symbols of the marker sent on one physical lane at `beat`
  // between the outer levels, as a damaged marker
  void damage_marker(int phys, int64_t beat, const std::vector<int>& symbols);
  // New marker timing from tx beat `at_beat`, as a partner restart does
  void restart(int64_t at_beat, int64_t first_marker_beat, uint8_t first_sequence);

  uint8_t symbol(int phys, int64_t index);  // tx symbol on a physical lane
  bool is_marker(int64_t beat) const;
  uint8_t sequence(int64_t beat) const;
  int64_t marker_at_or_before(int64_t beat) const;
  const uint8_t* payload(int logical, int64_t beat);  // nullptr when not held
  int64_t generated() const { return generated_; }
  const BuildConfig& cfg() const { return cfg_; }

 private:
  struct MapChange {
    int64_t from;
    int phys;
    int logical;
  };
  struct Schedule {
    int64_t from;
    int64_t first_marker;
    uint8_t first_sequence;
  };
  const Schedule& schedule(int64_t beat) const;
  void generate(int64_t beat);
  uint8_t* slot(int stream, int64_t beat);

  BuildConfig cfg_;
  std::vector<Prbs31> prbs_;
  std::vector<uint8_t> history_;
  std::vector<MapChange> map_;
  std::vector<Schedule> schedules_;
  struct Damage {
    int phys;
    int64_t beat;
    std::vector<int> symbols;
  };
  std::vector<Damage> damage_;
  int64_t generated_ = -1;
};

// Channel and PHY
struct ChannelConfig {
  // Symbol-spaced response, 3 pre-cursors, the main cursor, 8 post-cursors.
  // It is the 1+0.6D target with residual ISI for the FFE to remove.
  std::vector<double> taps = {0.01, -0.03, 0.08, 1.00, 0.70, 0.12,
                              0.06, 0.03, -0.02, 0.015, -0.01, 0.005};
  int main_index = 3;
  double rolloff = 0.5;
  double snr_db = 26.0;       // E[a^2] / sigma^2 with levels -3, -1, +1, +3
  double adc_scale = 8.0;     // ADC LSB per level unit
  bool quantize = true;
  double symbol_rate = 53.125e9;
};

struct LaneFault {
  int64_t loss_from = -1, loss_to = -1;  // signal lost over [from, to), noise only
  int detect_delay = 0;                   // beats signal detect stays high after a loss
  double noise_scale = 1.0;
  int64_t burst_from = -1, burst_to = -1;
  double burst_scale = 1.0;
  int64_t jump_beat = -1;
  int jump_ramp_beats = 0;
  double jump_ui = 0.0;
  // A second ramp, added to the first, for a drift that turns back
  int64_t return_beat = -1;
  int return_ramp_beats = 0;
  double return_ui = 0.0;
};

class Channel {
 public:
  Channel(const ChannelConfig& cfg, const BuildConfig& build, Partner& partner, uint64_t seed);

  void set_skew(int phys, int symbols, double fraction = 0.0);
  void set_frequency(double ppm, int64_t at_beat);
  void set_jitter(double amplitude_uipp, double frequency_hz);
  LaneFault& fault(int phys) { return faults_[phys]; }
  void set_snr(double snr_db);

  // The word delivered in beat b, with the phase code sum phi of beat b - 1
  void sample_beat(int phys, int64_t beat, double phi_codes, int8_t* out);
  void sample_beat_real(int phys, int64_t beat, double phi_codes, double* out);
  bool signal_detect(int phys, int64_t beat) const;
  double sigma() const { return sigma_; }
  double mean_abs() const;  // E|x| of the noiseless channel output, level units
  double pulse(double t) const;  // composite pulse, main cursor at t = 0
  double partner_position(double ref_time) const;
  double phase_offset(int phys, int64_t beat) const;
  // Partner symbol position that sample k of a word is taken at
  double sampling_position(int phys, int64_t beat, double phi_codes, int k) const;

 private:
  struct FreqSegment {
    double ref_start;
    double pos_start;
    double delta;
  };

  ChannelConfig cfg_;
  BuildConfig build_;
  Partner& partner_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  double sigma_ = 0.0;
  std::vector<double> grid_;
  double grid_start_ = 0.0, grid_end_ = 0.0;
  static constexpr int kGridPerUi = 256;
  std::vector<FreqSegment> freq_;
  double jitter_amplitude_ = 0.0, jitter_frequency_ = 0.0;
  std::vector<int> skew_;
  std::vector<double> fraction_;
  std::vector<LaneFault> faults_;
  std::vector<double> levels_;
};

// Unwrapped phase of one PI code stream, with the step check
class PhaseTracker {
 public:
  void reset() {
    code_ = 0;
    phase_ = 0;
  }
  // Returns the signed step taken, in codes
  int update(int code);
  int64_t phase() const { return phase_; }
  int code() const { return code_; }

 private:
  int code_ = 0;
  int64_t phase_ = 0;
};

// 1+alpha·D trellis theory: union bound over error events of single-level
// errors, SER = sum over L, e in {±2}^L of L (3/4)^L Q(d(e) / 2 sigma)
double ser_theory(double alpha, double sigma);
double snr_for_ser_theory(double alpha, double target_ser);
double snr_db_from_sigma(double sigma);
double sigma_from_snr_db(double snr_db);

// Sliding-block Viterbi on 1+alpha·D, floating point
class FloatMlse {
 public:
  FloatMlse(int block, int overlap, double alpha, std::array<double, 4> levels);
  // Detects `count` symbols from y[0..count) given the overlap on both sides
  // (y must hold overlap values before and after the range).
  void detect(const double* y, int count, uint8_t* decisions) const;

 private:
  int block_, overlap_;
  double alpha_;
  std::array<double, 4> levels_;
};

// Floating-point receiver of one lane: front end with AGC, FFE with sign-sign
// LMS, timing branch with Mueller-Muller detection and a second-order loop,
// and the sliding-block MLSE.
struct FloatRxConfig {
  int p = 160;
  int taps = 12;
  int pre = 3;
  int k = 16;
  int block = 16;
  int overlap = 8;
  double alpha = 0.6;
  double agc_target = 0.0;  // mean |x| for a unit level spacing of 1
  double lms_step = 2e-4;
  double kp = 0.05;
  double ki = 4e-4;
  int loop_delay = 5;
  double max_step = 4.0;
  bool adapt = true;
};

class FloatReceiver {
 public:
  explicit FloatReceiver(const FloatRxConfig& cfg, const std::vector<double>& initial_taps);
  // Takes the word of one beat and returns the code step for the next word
  double beat(const double* samples, uint8_t* decisions);
  const std::vector<double>& taps() const { return taps_; }
  double gain() const { return gain_; }
  double phase() const { return phase_; }
  double mse() const { return mse_; }

 private:
  FloatRxConfig cfg_;
  FloatMlse mlse_;
  std::vector<double> taps_;
  std::vector<double> x_;   // front-end history
  std::vector<double> z_;   // equalized history
  double gain_ = 1.0;
  double integrator_ = 0.0;
  double phase_ = 0.0;
  std::deque<double> pending_;
  double mse_ = 0.0;
  int last_level_ = 0;
};

// MMSE FFE for a channel, with the main tap at 1 and target 1+alpha·D
std::vector<double> mmse_taps(const ChannelConfig& channel, int taps, int pre, double alpha,
                              double sample_offset = 0.0);

// Link-manager model: answers remap requests with a policy
struct RemapRequest {
  int logical, failed, spare;
  int tag = 0;
};

class LinkManager {
 public:
  enum class Policy { accept, refuse, silent };
  struct Response {
    bool accept;
    int logical, failed, spare;
    int tag;
    bool stale = false;  // answers no outstanding request
  };

  void set_policy(Policy policy, int delay_beats) {
    policy_ = policy;
    delay_ = delay_beats;
  }
  void send_stale_next(bool stale) { stale_ = stale; }
  void set_ready_probability(double p) { ready_probability_ = p; }

  // Per cycle: ready to drive, then the handshake seen at the clock edge
  bool ready(std::mt19937_64& rng);
  void request(const RemapRequest& req, int64_t now);
  // A response to drive in this cycle, if any, held until taken
  bool response(int64_t now, Response& rsp);
  void taken();
  const std::vector<RemapRequest>& requests() const { return history_; }
  // Accepted requests that the partner must act on, taken once
  bool accepted(RemapRequest& req);

 private:
  struct Pending {
    Response rsp;
    int64_t due;
    bool answers_request;  // false for a stale response
  };
  Policy policy_ = Policy::accept;
  int delay_ = 20;
  bool stale_ = false;
  double ready_probability_ = 1.0;
  std::deque<Pending> queue_;
  std::deque<RemapRequest> moves_;
  std::vector<RemapRequest> history_;
};

}  // namespace ajr
