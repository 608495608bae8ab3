// Partner, channel and PHY sampling model for the timing-loop testbench
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace timing {

// Reference channel of the verification plan: the 1+0.6D target with three pre-cursors and
// eight post-cursors of residual ISI
const std::vector<double> kReferenceCursors = {0.01, -0.03, 0.08, 1.00, 0.70,  0.12,
                                               0.06, 0.03,  -0.02, 0.015, -0.01, 0.005};
constexpr int kReferencePre = 3;

struct ChannelParams {
  int p = 160;                       // samples per beat
  double symbol_rate = 53.125e9;     // reference symbol rate, 1/Tref
  double ppm = 200.0;                // partner frequency offset
  double sj_ui_pp = 0.2;             // sinusoidal jitter, peak to peak
  double sj_hz = 2e6;                // sinusoidal jitter frequency
  double noise_rms = 0.15;           // Gaussian noise, PAM4 level units (levels at +-1, +-3)
  double adc_per_level = 8.0;        // ADC LSB per level unit
  double start_phase = 0.0;          // partner phase at time zero, UI
  double rolloff = 0.5;              // raised-cosine shaping of each cursor
  std::vector<double> cursors = {-0.04, 1.0, 0.6, 0.07, -0.03, 0.02};
  int pre = 1;                       // cursors before the main one
  uint64_t seed = 1;
};

class Channel {
 public:
  explicit Channel(const ChannelParams& params);

  // Symbol position (in UI of the partner) of a PHY sampling time t, in Tref
  double position(double t) const;

  // ADC word delivered in `beat`, sampled with the unwrapped phase `phase_codes`
  void word(int64_t beat, double phase_codes, std::vector<int>& samples);

  // Received value (level units, no noise) at partner position u
  double received(double u);

  // Mean absolute received value at ideal sampling, with noise, over n symbols
  double mean_abs(int n);

  // Sampled channel: cursor response at integer UI offsets around the main cursor
  const std::vector<double>& cursors() const { return params_.cursors; }
  const ChannelParams& params() const { return params_; }

 private:
  double pulse(double t) const;
  int symbol(int64_t n);

  ChannelParams params_;
  double delta_;
  double sj_rad_per_tref_;
  std::vector<double> table_;
  int span_;
  int table_res_;
  std::mt19937_64 symbol_rng_;
  std::mt19937_64 noise_rng_;
  std::normal_distribution<double> normal_;
  std::deque<int> symbols_;
  int64_t first_symbol_;
};

}  // namespace timing
