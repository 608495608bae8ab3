// Partner, channel and PHY sampling model of the lane harness
#pragma once

#include <cstdint>
#include <random>
#include <vector>

namespace lane {

constexpr int kMarkerPeriod = 4096;
constexpr int kHeaderSymbols = 32;
constexpr int kSync = 0xF9A;

// PAM4 level index (0 to 3 for -3, -1, +1, +3) of a Gray-coded symbol and back
int level_of_bits(int bits);
int bits_of_level(int level);

// CRC-8 (0x07, initial value 0xFF, MSB first) over the lane ID and sequence bits
int marker_crc(int id, int seq);

// Transmitter of one logical lane: PRBS31 payload and a marker block every period
class Partner {
 public:
  Partner(int p, int lane_id, int marker_phase, uint32_t prbs_seed);

  // Gray-coded symbol bits of symbol n, counted from the first transmitted symbol
  int symbol_bits(int64_t n);
  int symbol_level(int64_t n) { return level_of_bits(symbol_bits(n)); }

  bool is_marker_beat(int64_t beat) const;
  int marker_seq(int64_t beat);
  int p() const { return p_; }

 private:
  void extend(int64_t beats);
  int prbs_bit();

  int p_;
  int lane_id_;
  int marker_phase_;
  uint32_t prbs_;
  int next_seq_ = 0;
  std::vector<uint8_t> bits_;
  std::vector<int> seq_of_beat_;
};

struct ChannelParams {
  int p = 32;
  double ppm = 0.0;
  double snr_db = 25.0;      // E[a^2] / sigma^2 with levels +-1 and +-3
  double adc_per_level = 8.0;
  double start_phase = 0.3;  // partner position at time zero, UI
  double rolloff = 0.5;
  std::vector<double> cursors = {0.01, -0.03, 0.06, 1.0, 0.6, 0.08, -0.04, 0.02, -0.01};
  int pre = 3;
  uint64_t seed = 1;
};

// Channel and PHY: partner position u(t) = t (1 + delta) + start_phase, raised-cosine pulses
class Channel {
 public:
  Channel(const ChannelParams& params, Partner& partner);

  double position(double t) const {
    if (t < step_at_) return t * (1.0 + delta_) + params_.start_phase;
    return step_at_ * (1.0 + delta_) + (t - step_at_) * (1.0 + step_delta_) + params_.start_phase;
  }

  // Frequency of the partner from sample time `at` on, with its phase continuous
  void set_frequency(double ppm, double at);

  // ADC word delivered in `beat` with the unwrapped phase `phase_codes` of the beat before
  void word(int64_t beat, double phase_codes, std::vector<int>& samples);

  // Mean absolute received value (level units) at ideal sampling, noise included
  double mean_abs(int n);

  // Least-squares FFE against the 1+alpha D target, main tap fixed at 1.0, in 1/64
  std::vector<int> design_taps(int taps, int pre, double alpha) const;

  double sigma() const { return sigma_; }

  // Noise of the words formed from now on, as an SNR in dB
  void set_snr_db(double snr_db);

 private:
  double pulse(double x) const;

  ChannelParams params_;
  Partner& partner_;
  double delta_;
  double step_delta_ = 0.0;
  double step_at_ = 1e300;
  double sigma_;
  int span_ = 10;
  int table_res_ = 256;
  std::vector<double> table_;
  std::mt19937_64 noise_rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
};

}  // namespace lane
