// Partner, channel and PHY sampling model of the lane harness
#include "lane_link.h"

#include <algorithm>
#include <cmath>

namespace lane {

namespace {

constexpr double kPi = 3.14159265358979323846;

double raised_cosine(double t, double beta) {
  double edge = 2.0 * beta * t;
  if (std::fabs(std::fabs(edge) - 1.0) < 1e-9) {
    double half = 1.0 / (2.0 * beta);
    return kPi / 4.0 * std::sin(kPi * half) / (kPi * half);
  }
  double sinc = (std::fabs(t) < 1e-12) ? 1.0 : std::sin(kPi * t) / (kPi * t);
  return sinc * std::cos(kPi * beta * t) / (1.0 - edge * edge);
}

constexpr int kLevels[4] = {-3, -1, 1, 3};

}  // namespace

int level_of_bits(int bits) {
  static const int table[4] = {0, 1, 3, 2};
  return table[bits & 3];
}

int bits_of_level(int level) {
  static const int table[4] = {0, 1, 3, 2};
  return table[level & 3];
}

int marker_crc(int id, int seq) {
  uint32_t data = (static_cast<uint32_t>(id & 0xF) << 8) | static_cast<uint32_t>(seq & 0xFF);
  int crc = 0xFF;
  for (int i = 11; i >= 0; i--) {
    int feedback = ((crc >> 7) & 1) ^ static_cast<int>((data >> i) & 1);
    crc = (crc << 1) & 0xFF;
    if (feedback) crc ^= 0x07;
  }
  return crc;
}

Partner::Partner(int p, int lane_id, int marker_phase, uint32_t prbs_seed)
    : p_(p),
      lane_id_(lane_id),
      marker_phase_(marker_phase % kMarkerPeriod),
      prbs_(prbs_seed & 0x7FFFFFFF) {
  if (prbs_ == 0) prbs_ = 1;
  next_seq_ = static_cast<int>(prbs_seed >> 8) & 0xFF;
}

int Partner::prbs_bit() {
  // x^31 + x^28 + 1
  uint32_t bit = ((prbs_ >> 30) ^ (prbs_ >> 27)) & 1;
  prbs_ = ((prbs_ << 1) | bit) & 0x7FFFFFFF;
  return static_cast<int>(bit);
}

void Partner::extend(int64_t beats) {
  while (static_cast<int64_t>(seq_of_beat_.size()) < beats) {
    int64_t beat = static_cast<int64_t>(seq_of_beat_.size());
    if (is_marker_beat(beat)) {
      int seq = next_seq_;
      next_seq_ = (next_seq_ + 1) & 0xFF;
      uint32_t header = (static_cast<uint32_t>(kSync) << 20) |
                        (static_cast<uint32_t>(lane_id_ & 0xF) << 16) |
                        (static_cast<uint32_t>(seq) << 8) |
                        static_cast<uint32_t>(marker_crc(lane_id_, seq));
      for (int k = 0; k < p_; k++) {
        int high;
        if (k < kHeaderSymbols) {
          high = static_cast<int>((header >> (kHeaderSymbols - 1 - k)) & 1);
        } else {
          high = (k % 2 == 0) ? 1 : 0;
        }
        bits_.push_back(static_cast<uint8_t>(high ? 2 : 0));
      }
      seq_of_beat_.push_back(seq);
    } else {
      for (int k = 0; k < p_; k++) {
        int first = prbs_bit();
        int second = prbs_bit();
        bits_.push_back(static_cast<uint8_t>((first << 1) | second));
      }
      seq_of_beat_.push_back(-1);
    }
  }
}

int Partner::symbol_bits(int64_t n) {
  if (n < 0) return 0;
  extend(n / p_ + 1);
  return bits_[static_cast<size_t>(n)];
}

bool Partner::is_marker_beat(int64_t beat) const {
  return beat >= 0 && beat % kMarkerPeriod == marker_phase_;
}

int Partner::marker_seq(int64_t beat) {
  extend(beat + 1);
  return seq_of_beat_[static_cast<size_t>(beat)];
}

Channel::Channel(const ChannelParams& params, Partner& partner)
    : params_(params),
      partner_(partner),
      delta_(params.ppm * 1e-6),
      sigma_(std::sqrt(5.0 / std::pow(10.0, params.snr_db / 10.0))),
      noise_rng_(params.seed * 7 + 3) {
  int entries = 2 * span_ * table_res_ + 1;
  table_.resize(entries);
  for (int i = 0; i < entries; i++) {
    double t = static_cast<double>(i) / table_res_ - span_;
    double value = 0.0;
    for (size_t c = 0; c < params_.cursors.size(); c++) {
      value += params_.cursors[c] *
               raised_cosine(t - (static_cast<double>(c) - params_.pre), params_.rolloff);
    }
    table_[i] = value;
  }
}

void Channel::set_frequency(double ppm, double at) {
  step_delta_ = ppm * 1e-6;
  step_at_ = at;
}

void Channel::set_snr_db(double snr_db) { sigma_ = std::sqrt(5.0 / std::pow(10.0, snr_db / 10.0)); }

double Channel::pulse(double x) const {
  double f = (x + span_) * table_res_;
  if (f <= 0.0 || f >= static_cast<double>(table_.size() - 1)) return 0.0;
  auto i = static_cast<size_t>(f);
  double frac = f - static_cast<double>(i);
  return table_[i] * (1.0 - frac) + table_[i + 1] * frac;
}

void Channel::word(int64_t beat, double phase_codes, std::vector<int>& samples) {
  samples.resize(params_.p);
  double base = static_cast<double>(params_.p) * static_cast<double>(beat) + phase_codes / 64.0;
  for (int k = 0; k < params_.p; k++) {
    double u = position(base + k);
    auto centre = static_cast<int64_t>(std::floor(u));
    double value = 0.0;
    for (int64_t n = centre - span_; n <= centre + span_; n++) {
      if (n < 0) continue;
      value += kLevels[partner_.symbol_level(n)] * pulse(u - static_cast<double>(n));
    }
    value += sigma_ * normal_(noise_rng_);
    long code = std::lround(value * params_.adc_per_level);
    samples[k] = static_cast<int>(std::clamp(code, -64L, 63L));
  }
}

double Channel::mean_abs(int n) {
  std::mt19937_64 rng(params_.seed + 77);
  size_t span = params_.cursors.size();
  std::vector<int> local(static_cast<size_t>(n) + span);
  for (auto& s : local) s = kLevels[rng() & 3];
  double sum = 0.0;
  for (int i = 0; i < n; i++) {
    double value = 0.0;
    for (size_t c = 0; c < span; c++) value += params_.cursors[c] * local[i + span - 1 - c];
    value += sigma_ * normal_(rng);
    sum += std::fabs(value);
  }
  return sum / n;
}

std::vector<int> Channel::design_taps(int taps, int pre, double alpha) const {
  // Sampled channel at the symbol instants, cursor index c at delay c - pre
  auto h = [&](int m) {
    int c = m + params_.pre;
    return (c >= 0 && c < static_cast<int>(params_.cursors.size())) ? params_.cursors[c] : 0.0;
  };
  std::vector<int> free;
  for (int j = 0; j < taps; j++) {
    if (j != pre) free.push_back(j);
  }
  int n = static_cast<int>(free.size());
  int span = taps + static_cast<int>(params_.cursors.size()) + 2;

  // Normal equations of 5 |combined - target|^2 + sigma^2 |taps|^2, main tap fixed
  std::vector<std::vector<double>> a(n, std::vector<double>(n + 1, 0.0));
  for (int m = -span; m <= span; m++) {
    double target = (m == 0) ? 1.0 : (m == 1 ? alpha : 0.0);
    double fixed = h(m);
    for (int r = 0; r < n; r++) {
      double hr = h(m - free[r] + pre);
      for (int c = 0; c < n; c++) a[r][c] += 5.0 * hr * h(m - free[c] + pre);
      a[r][n] += 5.0 * hr * (target - fixed);
    }
  }
  for (int r = 0; r < n; r++) a[r][r] += sigma_ * sigma_;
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
  result[pre] = 64;
  for (int r = 0; r < n; r++) {
    double value = (a[r][r] != 0.0) ? a[r][n] / a[r][r] : 0.0;
    result[free[r]] = static_cast<int>(std::clamp(std::lround(value * 64.0), -128L, 127L));
  }
  return result;
}

}  // namespace lane
