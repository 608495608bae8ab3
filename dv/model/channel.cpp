// Channel with ISI, noise, frequency offset, jitter and lane faults, and the
// ADC and PI model of the PHY
#include <algorithm>
#include <cmath>

#include "ajr_model.h"

namespace ajr {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kPulseHalfSpan = 6.0;

double raised_cosine(double t, double beta) {
  if (std::fabs(t) < 1e-12) return 1.0;
  double sinc = std::sin(kPi * t) / (kPi * t);
  double x = 2.0 * beta * t;
  if (std::fabs(std::fabs(x) - 1.0) < 1e-9) return (kPi / 4.0) * std::sin(kPi / (2 * beta)) / (kPi / (2 * beta));
  return sinc * std::cos(kPi * beta * t) / (1.0 - x * x);
}

double ramp(int64_t beat, int64_t start, int ramp_beats, double ui) {
  if (start < 0 || beat < start) return 0.0;
  if (ramp_beats <= 0) return ui;
  double progress = double(beat - start) / ramp_beats;
  return ui * std::min(1.0, progress);
}

}  // namespace

double sigma_from_snr_db(double snr_db) { return std::sqrt(5.0 / std::pow(10.0, snr_db / 10.0)); }
double snr_db_from_sigma(double sigma) { return 10.0 * std::log10(5.0 / (sigma * sigma)); }

Channel::Channel(const ChannelConfig& cfg, const BuildConfig& build, Partner& partner,
                 uint64_t seed)
    : cfg_(cfg), build_(build), partner_(partner), rng_(seed) {
  sigma_ = sigma_from_snr_db(cfg.snr_db);
  int n = int(cfg.taps.size());
  grid_start_ = -cfg.main_index - kPulseHalfSpan;
  grid_end_ = (n - 1 - cfg.main_index) + kPulseHalfSpan;
  int points = int((grid_end_ - grid_start_) * kGridPerUi) + 2;
  grid_.resize(points);
  for (int i = 0; i < points; ++i) {
    double t = grid_start_ + double(i) / kGridPerUi;
    double v = 0.0;
    for (int j = 0; j < n; ++j) v += cfg.taps[j] * raised_cosine(t - (j - cfg.main_index), cfg.rolloff);
    grid_[i] = v;
  }
  freq_.push_back({0.0, 0.0, 0.0});
  skew_.assign(build.phys(), 0);
  fraction_.assign(build.phys(), 0.0);
  faults_.assign(build.phys(), LaneFault{});
}

void Channel::set_snr(double snr_db) {
  cfg_.snr_db = snr_db;
  sigma_ = sigma_from_snr_db(snr_db);
}

void Channel::set_skew(int phys, int symbols, double fraction) {
  skew_[phys] = symbols;
  fraction_[phys] = fraction;
}

double Channel::partner_position(double ref_time) const {
  for (auto it = freq_.rbegin(); it != freq_.rend(); ++it)
    if (it->ref_start <= ref_time || std::next(it) == freq_.rend())
      return it->pos_start + (ref_time - it->ref_start) * (1.0 + it->delta);
  return ref_time;
}

void Channel::set_frequency(double ppm, int64_t at_beat) {
  double ref = double(at_beat) * build_.p;
  double pos = partner_position(ref);
  freq_.push_back({ref, pos, ppm * 1e-6});
}

void Channel::set_jitter(double amplitude_uipp, double frequency_hz) {
  jitter_amplitude_ = amplitude_uipp;
  jitter_frequency_ = frequency_hz;
}

double Channel::pulse(double t) const {
  if (t <= grid_start_ || t >= grid_end_) return 0.0;
  double x = (t - grid_start_) * kGridPerUi;
  int i = int(x);
  double f = x - i;
  return grid_[i] * (1.0 - f) + grid_[i + 1] * f;
}

double Channel::phase_offset(int phys, int64_t beat) const {
  const LaneFault& f = faults_[phys];
  return ramp(beat, f.jump_beat, f.jump_ramp_beats, f.jump_ui) +
         ramp(beat, f.return_beat, f.return_ramp_beats, f.return_ui);
}

double Channel::sampling_position(int phys, int64_t beat, double phi_codes, int k) const {
  double ref = double(beat) * build_.p + k + phi_codes / 64.0;
  double u = partner_position(ref) - skew_[phys] - fraction_[phys] + phase_offset(phys, beat);
  if (jitter_amplitude_ > 0.0)
    u += 0.5 * jitter_amplitude_ * std::sin(2.0 * kPi * jitter_frequency_ * ref / cfg_.symbol_rate);
  return u;
}

bool Channel::signal_detect(int phys, int64_t beat) const {
  const LaneFault& f = faults_[phys];
  if (f.loss_from < 0 || beat < f.loss_from + f.detect_delay) return true;
  return f.loss_to >= 0 && beat >= f.loss_to;
}

double Channel::mean_abs() const {
  std::mt19937_64 rng(7);
  int n = int(cfg_.taps.size());
  double sum = 0.0;
  const int trials = 20000;
  for (int t = 0; t < trials; ++t) {
    double v = 0.0;
    for (int j = 0; j < n; ++j) v += cfg_.taps[j] * (2.0 * int(rng() & 3) - 3.0);
    sum += std::fabs(v);
  }
  return sum / trials;
}

void Channel::sample_beat_real(int phys, int64_t beat, double phi_codes, double* out) {
  const LaneFault& f = faults_[phys];
  bool lost = f.loss_from >= 0 && beat >= f.loss_from && (f.loss_to < 0 || beat < f.loss_to);
  bool burst = f.burst_from >= 0 && beat >= f.burst_from && beat < f.burst_to;
  double sigma = sigma_ * f.noise_scale * (burst ? f.burst_scale : 1.0);
  double jump = phase_offset(phys, beat);
  double offset = -skew_[phys] - fraction_[phys] + jump;
  // Symbol levels under the whole word, fetched once
  double first_ref = double(beat) * build_.p + phi_codes / 64.0;
  double span_jitter = jitter_amplitude_ + 1.0;
  int64_t low = int64_t(std::floor(partner_position(first_ref) + offset - grid_end_ - span_jitter));
  int64_t high = int64_t(std::ceil(partner_position(first_ref + build_.p) + offset - grid_start_ + span_jitter));
  levels_.resize(size_t(high - low + 1));
  if (!lost)
    for (int64_t m = low; m <= high; ++m) levels_[size_t(m - low)] = symbol_level(partner_.symbol(phys, m));

  for (int k = 0; k < build_.p; ++k) {
    double ref = first_ref + k;
    double u = partner_position(ref) + offset;
    if (jitter_amplitude_ > 0.0)
      u += 0.5 * jitter_amplitude_ * std::sin(2.0 * kPi * jitter_frequency_ * ref / cfg_.symbol_rate);
    double v = 0.0;
    if (!lost) {
      int64_t first = std::max(low, int64_t(std::ceil(u - grid_end_)));
      int64_t last = std::min(high, int64_t(std::floor(u - grid_start_)));
      for (int64_t m = first; m <= last; ++m) v += levels_[size_t(m - low)] * pulse(u - double(m));
    }
    out[k] = v + sigma * gauss_(rng_);
  }
}

void Channel::sample_beat(int phys, int64_t beat, double phi_codes, int8_t* out) {
  std::vector<double> real(build_.p);
  sample_beat_real(phys, beat, phi_codes, real.data());
  for (int k = 0; k < build_.p; ++k) {
    long code = std::lround(real[k] * cfg_.adc_scale);
    out[k] = int8_t(std::clamp(code, -64L, 63L));
  }
}

int PhaseTracker::update(int code) {
  int step = ((code - code_) & 63);
  if (step >= 32) step -= 64;
  code_ = code & 63;
  phase_ += step;
  return step;
}

}  // namespace ajr
