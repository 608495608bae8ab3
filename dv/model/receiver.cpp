// Floating-point receiver, 1+alpha·D theory and the MMSE equalizer
#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "ajr_model.h"

namespace ajr {

namespace {

double q_function(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

const uint8_t kIndexBits[4] = {kSymM3, kSymM1, kSymP1, kSymP3};

}  // namespace

double ser_theory(double alpha, double sigma) {
  const int max_length = 12;
  double ser = 0.0;
  for (int length = 1; length <= max_length; ++length) {
    double weight = length * std::pow(0.75, length);
    for (uint32_t signs = 0; signs < (1u << length); ++signs) {
      double d2 = 0.0;
      double previous = 0.0;
      for (int i = 0; i <= length; ++i) {
        double e = i < length ? (((signs >> i) & 1) ? 2.0 : -2.0) : 0.0;
        double out = e + alpha * previous;
        d2 += out * out;
        previous = e;
      }
      ser += weight * q_function(std::sqrt(d2) / (2.0 * sigma));
    }
  }
  return ser;
}

double snr_for_ser_theory(double alpha, double target_ser) {
  double low = 5.0, high = 40.0;
  for (int i = 0; i < 60; ++i) {
    double mid = 0.5 * (low + high);
    if (ser_theory(alpha, sigma_from_snr_db(mid)) > target_ser)
      low = mid;
    else
      high = mid;
  }
  return 0.5 * (low + high);
}

FloatMlse::FloatMlse(int block, int overlap, double alpha, std::array<double, 4> levels)
    : block_(block), overlap_(overlap), alpha_(alpha), levels_(levels) {}

void FloatMlse::detect(const double* y, int count, uint8_t* decisions) const {
  const int steps = block_ + 2 * overlap_;
  std::vector<std::array<uint8_t, 4>> survivor(steps);
  for (int start = 0; start < count; start += block_) {
    std::array<double, 4> metric{0.0, 0.0, 0.0, 0.0};
    const double* window = y + start - overlap_;
    for (int t = 0; t < steps; ++t) {
      std::array<double, 4> next;
      for (int now = 0; now < 4; ++now) {
        double best = 1e300;
        uint8_t from = 0;
        for (int before = 0; before < 4; ++before) {
          double expected = levels_[now] + alpha_ * levels_[before];
          double err = window[t] - expected;
          double m = metric[before] + err * err;
          if (m < best) {
            best = m;
            from = uint8_t(before);
          }
        }
        next[now] = best;
        survivor[t][now] = from;
      }
      metric = next;
    }
    int state = int(std::min_element(metric.begin(), metric.end()) - metric.begin());
    for (int t = steps - 1; t >= 0; --t) {
      int decided = t - overlap_;
      if (decided >= 0 && decided < block_ && start + decided < count)
        decisions[start + decided] = kIndexBits[state];
      state = survivor[t][state];
    }
  }
}

std::vector<double> mmse_taps(const ChannelConfig& channel, int taps, int pre, double alpha,
                              double sample_offset) {
  // Sampled channel, h[m] for m = -main_index .. len - 1 - main_index
  int n = int(channel.taps.size());
  auto h = [&](int m) -> double {
    double t = m + sample_offset;
    double v = 0.0;
    double beta = channel.rolloff;
    for (int j = 0; j < n; ++j) {
      double x = t - (j - channel.main_index);
      double rc;
      if (std::fabs(x) < 1e-12) {
        rc = 1.0;
      } else {
        double pi = 3.14159265358979323846;
        double y = 2.0 * beta * x;
        rc = std::fabs(std::fabs(y) - 1.0) < 1e-9
                 ? (pi / 4.0) * std::sin(pi / (2 * beta)) / (pi / (2 * beta))
                 : std::sin(pi * x) / (pi * x) * std::cos(pi * beta * x) / (1.0 - y * y);
      }
      if (std::fabs(x) <= 6.0) v += channel.taps[j] * rc;
    }
    return v;
  };

  double sigma = sigma_from_snr_db(channel.snr_db);
  int q_low = -channel.main_index - pre - 6;
  int q_high = (taps - 1) + (n - 1 - channel.main_index) - pre + 6;
  std::vector<int> free;
  for (int j = 0; j < taps; ++j)
    if (j != pre) free.push_back(j);
  int u = int(free.size());

  // Normal equations of 5 |f - t|^2 + sigma^2 |c|^2 with c[pre] = 1
  std::vector<std::vector<double>> a(u, std::vector<double>(u + 1, 0.0));
  for (int q = q_low; q <= q_high; ++q) {
    double target = q == 0 ? 1.0 : (q == 1 ? alpha : 0.0);
    double fixed = h(q);  // c[pre] = 1 contributes h[q + pre - pre]
    std::vector<double> row(u);
    for (int i = 0; i < u; ++i) row[i] = h(q + pre - free[i]);
    for (int i = 0; i < u; ++i) {
      for (int j = 0; j < u; ++j) a[i][j] += 5.0 * row[i] * row[j];
      a[i][u] += 5.0 * row[i] * (target - fixed);
    }
  }
  for (int i = 0; i < u; ++i) a[i][i] += sigma * sigma;
  for (int col = 0; col < u; ++col) {
    int pivot = col;
    for (int r = col + 1; r < u; ++r)
      if (std::fabs(a[r][col]) > std::fabs(a[pivot][col])) pivot = r;
    std::swap(a[col], a[pivot]);
    for (int r = 0; r < u; ++r) {
      if (r == col) continue;
      double factor = a[r][col] / a[col][col];
      for (int c = col; c <= u; ++c) a[r][c] -= factor * a[col][c];
    }
  }
  std::vector<double> c(taps, 0.0);
  c[pre] = 1.0;
  for (int i = 0; i < u; ++i) c[free[i]] = a[i][u] / a[i][i];
  return c;
}

FloatReceiver::FloatReceiver(const FloatRxConfig& cfg, const std::vector<double>& initial_taps)
    : cfg_(cfg), mlse_(cfg.block, cfg.overlap, cfg.alpha, {-3.0, -1.0, 1.0, 3.0}),
      taps_(initial_taps) {
  x_.assign(size_t(4 * cfg.p), 0.0);
  z_.assign(size_t(4 * cfg.p), 0.0);
  for (int i = 0; i < cfg.loop_delay - 1; ++i) pending_.push_back(0.0);
}

double FloatReceiver::beat(const double* samples, uint8_t* decisions) {
  const int p = cfg_.p;
  const int ring = 4 * p;

  // Front end and AGC
  double mean_abs = 0.0;
  std::rotate(x_.begin(), x_.begin() + p, x_.end());
  for (int k = 0; k < p; ++k) {
    double v = samples[k] * gain_;
    x_[ring - p + k] = v;
    mean_abs += std::fabs(v);
  }
  mean_abs /= p;
  if (cfg_.agc_target > 0.0) gain_ *= 1.0 + 0.02 * (cfg_.agc_target - mean_abs) / cfg_.agc_target;

  // FFE: output k of this beat is symbol k - pre of the beat
  std::rotate(z_.begin(), z_.begin() + p, z_.end());
  for (int k = 0; k < p; ++k) {
    int n = ring - p + k - cfg_.pre;
    double acc = 0.0;
    for (int j = 0; j < cfg_.taps; ++j) acc += taps_[j] * x_[n + cfg_.pre - j];
    z_[ring - p + k - cfg_.pre] = acc;
  }

  // Tentative decisions over the previous beat, carried across beats
  const double levels[4] = {-3.0, -1.0, 1.0, 3.0};
  std::vector<int> decided(p + 1);
  decided[0] = last_level_;
  for (int i = 0; i < p; ++i) {
    double v = z_[ring - 2 * p + i];
    double best = 1e300;
    for (int a = 0; a < 4; ++a) {
      double e = std::fabs(v - (levels[a] + cfg_.alpha * levels[decided[i]]));
      if (e < best) {
        best = e;
        decided[i + 1] = a;
      }
    }
  }
  last_level_ = decided[p];

  // Timing detector and sign-sign LMS at K positions
  double pd = 0.0;
  double squared = 0.0;
  int stride = p / cfg_.k;
  for (int position = 0; position < cfg_.k; ++position) {
    int i = position * stride + stride / 2;
    int n = ring - 2 * p + i;
    double expected_previous = levels[decided[i]] + cfg_.alpha * levels[i >= 1 ? decided[i - 1] : 0];
    double expected = levels[decided[i + 1]] + cfg_.alpha * levels[decided[i]];
    double error_previous = z_[n - 1] - expected_previous;
    double error = z_[n] - expected;
    pd += error * expected_previous - error_previous * expected;
    squared += error * error;
    if (cfg_.adapt) {
      for (int j = 0; j < cfg_.taps; ++j) {
        if (j == cfg_.pre || j == cfg_.pre - 1) continue;
        double x = x_[n + cfg_.pre - j];
        double sign = ((error > 0) == (x > 0)) ? 1.0 : -1.0;
        taps_[j] -= cfg_.lms_step * sign;
      }
    }
  }
  mse_ = squared / cfg_.k;

  // Second-order loop with the round-trip delay
  integrator_ += cfg_.ki * pd;
  double step = std::clamp(integrator_ + cfg_.kp * pd, -cfg_.max_step, cfg_.max_step);
  pending_.push_back(step);
  double applied = pending_.front();
  pending_.pop_front();
  phase_ += applied;

  // MLSE on the previous beat, with the overlap on both sides
  mlse_.detect(&z_[ring - 3 * p], p, decisions);
  return applied;
}

}  // namespace ajr
