// Partner, channel and PHY sampling model for the timing-loop testbench
#include "timing_channel.h"

#include <algorithm>
#include <cmath>

namespace timing {

namespace {

constexpr double kPi = 3.14159265358979323846;

double raised_cosine(double t, double beta) {
  double sinc = (std::fabs(t) < 1e-12) ? 1.0 : std::sin(kPi * t) / (kPi * t);
  double edge = 2.0 * beta * t;
  if (std::fabs(std::fabs(edge) - 1.0) < 1e-9) {
    double half = 1.0 / (2.0 * beta);
    return kPi / 4.0 * std::sin(kPi * half) / (kPi * half);
  }
  return sinc * std::cos(kPi * beta * t) / (1.0 - edge * edge);
}

}  // namespace

Channel::Channel(const ChannelParams& params)
    : params_(params),
      delta_(params.ppm * 1e-6),
      sj_rad_per_tref_(2.0 * kPi * params.sj_hz / params.symbol_rate),
      span_(12),
      table_res_(512),
      symbol_rng_(params.seed * 2 + 1),
      noise_rng_(params.seed * 2 + 2),
      normal_(0.0, 1.0),
      first_symbol_(0) {
  // Pulse table over [-span, span] UI, linear interpolation between entries
  int entries = 2 * span_ * table_res_ + 1;
  table_.resize(entries);
  for (int i = 0; i < entries; i++) {
    double t = static_cast<double>(i) / table_res_ - span_;
    double value = 0.0;
    for (size_t c = 0; c < params_.cursors.size(); c++) {
      double offset = static_cast<double>(c) - params_.pre;
      value += params_.cursors[c] * raised_cosine(t - offset, params_.rolloff);
    }
    table_[i] = value;
  }
}

double Channel::pulse(double t) const {
  double x = (t + span_) * table_res_;
  if (x <= 0.0 || x >= static_cast<double>(table_.size() - 1)) return 0.0;
  auto i = static_cast<size_t>(x);
  double f = x - static_cast<double>(i);
  return table_[i] * (1.0 - f) + table_[i + 1] * f;
}

int Channel::symbol(int64_t n) {
  if (n < first_symbol_) return 0;
  while (first_symbol_ + static_cast<int64_t>(symbols_.size()) <= n) {
    symbols_.push_back(static_cast<int>(symbol_rng_() & 3) * 2 - 3);
  }
  return symbols_[static_cast<size_t>(n - first_symbol_)];
}

double Channel::position(double t) const {
  double jitter = 0.5 * params_.sj_ui_pp * std::sin(sj_rad_per_tref_ * t);
  return t * (1.0 + delta_) - jitter + params_.start_phase;
}

double Channel::received(double u) {
  auto lo = static_cast<int64_t>(std::floor(u)) - span_;
  auto hi = static_cast<int64_t>(std::floor(u)) + span_;
  double value = 0.0;
  for (int64_t n = lo; n <= hi; n++) {
    value += symbol(n) * pulse(u - static_cast<double>(n));
  }
  return value;
}

void Channel::word(int64_t beat, double phase_codes, std::vector<int>& samples) {
  samples.resize(params_.p);
  double base = static_cast<double>(params_.p) * static_cast<double>(beat) + phase_codes / 64.0;
  for (int k = 0; k < params_.p; k++) {
    double u = position(base + k);
    double value = received(u) + params_.noise_rms * normal_(noise_rng_);
    long code = std::lround(value * params_.adc_per_level);
    samples[k] = static_cast<int>(std::clamp(code, -64L, 63L));
  }
  // Keep a window of symbols around the current position
  int64_t keep_from = static_cast<int64_t>(std::floor(position(base))) - 4 * span_ - 64;
  while (first_symbol_ < keep_from && !symbols_.empty()) {
    symbols_.pop_front();
    first_symbol_++;
  }
}

double Channel::mean_abs(int n) {
  std::mt19937_64 rng(params_.seed + 77);
  std::vector<int> local(static_cast<size_t>(n) + params_.cursors.size());
  for (auto& s : local) s = static_cast<int>(rng() & 3) * 2 - 3;
  double sum = 0.0;
  for (int i = 0; i < n; i++) {
    double value = 0.0;
    for (size_t c = 0; c < params_.cursors.size(); c++) {
      value += params_.cursors[c] * local[i + params_.cursors.size() - 1 - c];
    }
    value += params_.noise_rms * normal_(rng);
    sum += std::fabs(value);
  }
  return sum / n;
}

}  // namespace timing
