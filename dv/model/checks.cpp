// Self-checks of the model and the floating-point link runs
#include <algorithm>
#include <cmath>
#include <cstdio>

#include "ajr_checks.h"

namespace ajr {

bool check_marker_format(std::string& log) {
  bool ok = true;
  char line[160];

  // CRC of twelve zero bits from 0xFF, worked bit by bit
  uint8_t crc = 0xFF;
  for (int i = 0; i < 12; ++i) crc = uint8_t((crc << 1) ^ ((crc & 0x80) ? 0x07 : 0x00));
  if (marker_crc(0, 0) != crc) ok = false;
  std::snprintf(line, sizeof line, "crc(id 0, seq 0) = 0x%02X, expected 0x%02X\n", marker_crc(0, 0), crc);
  log += line;

  // Every single-bit change of ID and sequence changes the CRC
  for (int id = 0; id < 16; ++id)
    for (int seq = 0; seq < 256; ++seq)
      for (int bit = 0; bit < 12; ++bit) {
        uint32_t m = uint32_t(id << 8 | seq) ^ (1u << bit);
        if (marker_crc(uint8_t(m >> 8), uint8_t(m)) == marker_crc(uint8_t(id), uint8_t(seq))) ok = false;
      }

  // Header layout and fill
  uint8_t block[160];
  marker_block(5, 0x3C, 160, block);
  uint32_t header = 0;
  for (int i = 0; i < 32; ++i) {
    if (block[i] != kSymP3 && block[i] != kSymM3) ok = false;
    header = (header << 1) | (block[i] == kSymP3);
  }
  if ((header >> 20) != kMarkerSync || ((header >> 16) & 0xF) != 5 || ((header >> 8) & 0xFF) != 0x3C ||
      (header & 0xFF) != marker_crc(5, 0x3C))
    ok = false;
  for (int i = 32; i < 160; ++i)
    if (block[i] != ((i % 2 == 0) ? kSymP3 : kSymM3)) ok = false;
  std::snprintf(line, sizeof line, "marker header 0x%08X\n", header);
  log += line;
  return ok;
}

bool check_phase_unwrap(std::string& log) {
  // From code 60: over the wrap up and down, the step limit either way, one
  // past it, and the two ends of the -32 to +31 range
  struct Case {
    int code, step;
  };
  const Case cases[] = {{0, +4}, {60, -4}, {0, +4}, {5, +5}, {0, -5}, {31, +31}, {63, -32}, {63, 0}, {30, +31},
                        {62, -32}, {58, -4}, {62, +4}};
  PhaseTracker tracker;
  tracker.reset();
  tracker.update(60);
  int64_t phase = tracker.phase();
  bool ok = true;
  char line[120];
  for (const Case& c : cases) {
    int step = tracker.update(c.code);
    phase += c.step;
    if (step != c.step || tracker.phase() != phase) {
      ok = false;
      std::snprintf(line, sizeof line, "unwrap to code %d gave step %d, expected %d\n", c.code, step, c.step);
      log += line;
    }
  }
  std::snprintf(line, sizeof line, "phase unwrap: %zu steps %s\n", sizeof cases / sizeof cases[0],
                ok ? "as expected" : "wrong");
  log += line;
  return ok;
}

double mlse_ser(double alpha, double snr_db, int64_t symbols, uint64_t seed, int block, int overlap) {
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, sigma_from_snr_db(snr_db));
  const int chunk = 4096;
  FloatMlse mlse(block, overlap, alpha, {-3.0, -1.0, 1.0, 3.0});
  std::vector<uint8_t> sent(chunk + 2 * overlap);
  std::vector<double> y(chunk + 2 * overlap);
  std::vector<uint8_t> decided(chunk);
  const uint8_t bits[4] = {kSymM3, kSymM1, kSymP1, kSymP3};
  int64_t errors = 0, counted = 0;
  uint8_t previous = bits[rng() & 3];
  while (counted < symbols) {
    for (int i = 0; i < chunk + 2 * overlap; ++i) {
      uint8_t s = bits[rng() & 3];
      sent[i] = s;
      y[i] = symbol_level(s) + alpha * symbol_level(previous) + gauss(rng);
      previous = s;
    }
    mlse.detect(y.data() + overlap, chunk, decided.data());
    for (int i = 0; i < chunk; ++i) errors += decided[i] != sent[i + overlap];
    counted += chunk;
    // Each chunk starts a fresh sequence, so its first block has no history
    previous = bits[rng() & 3];
  }
  return double(errors) / double(counted);
}

FloatLinkResult float_link_ser(const ChannelConfig& channel_cfg, int p, int64_t beats,
                               int64_t settle_beats, uint64_t seed, double ppm,
                               double jitter_uipp, double jitter_hz) {
  BuildConfig build = small_build(1, p, 12);
  build.p = p;
  build.k = p >= 64 ? 16 : p / 4;
  Partner partner(build, seed, 1000000000);
  ChannelConfig cfg = channel_cfg;
  cfg.quantize = false;
  Channel channel(cfg, build, partner, seed + 1);
  channel.set_frequency(ppm, 0);
  if (jitter_uipp > 0.0) channel.set_jitter(jitter_uipp, jitter_hz);

  FloatRxConfig rx_cfg;
  rx_cfg.p = p;
  rx_cfg.k = build.k;
  rx_cfg.agc_target = channel.mean_abs();
  FloatReceiver rx(rx_cfg, mmse_taps(cfg, 12, 3, 0.6));

  std::vector<double> samples(p);
  std::vector<uint8_t> decided(p);
  std::vector<uint8_t> history;
  std::vector<double> phases;
  double phi = 0.0;
  FloatLinkResult result;
  int64_t offset = 0;
  bool aligned = false;
  int64_t errors = 0, counted = 0;
  for (int64_t b = 0; b < beats; ++b) {
    channel.sample_beat_real(0, b, phi, samples.data());
    phi += rx.beat(samples.data(), decided.data());
    if (b < 3) continue;
    // Decisions of beat b are sample indices (b - 2) P to (b - 1) P
    int64_t first = (b - 2) * p;
    if (b >= settle_beats && !aligned) {
      // Nearest tx symbol of the first decision
      double u = channel.partner_position(double(first) + phi / 64.0);
      int64_t guess = int64_t(std::llround(u));
      int best = 0, best_errors = p + 1;
      for (int shift = -8; shift <= 8; ++shift) {
        int e = 0;
        for (int k = 0; k < p; ++k) e += decided[k] != partner.symbol(0, guess + shift + k);
        if (e < best_errors) {
          best_errors = e;
          best = shift;
        }
      }
      offset = guess + best - first;
      aligned = true;
    }
    if (aligned) {
      for (int k = 0; k < p; ++k) errors += decided[k] != partner.symbol(0, first + k + offset);
      counted += p;
    }
  }
  result.ser = counted ? double(errors) / double(counted) : 1.0;
  result.errors = errors;
  result.symbols = counted;
  result.final_phase_codes = phi;
  result.taps = rx.taps();
  return result;
}

double interpolate_snr(const std::vector<std::pair<double, double>>& curve, double target_ser) {
  // Linear in log10(SER) between the two points that bracket the target
  for (size_t i = 1; i < curve.size(); ++i) {
    double s0 = curve[i - 1].first, s1 = curve[i].first;
    double l0 = std::log10(std::max(curve[i - 1].second, 1e-12));
    double l1 = std::log10(std::max(curve[i].second, 1e-12));
    double lt = std::log10(target_ser);
    if ((l0 - lt) * (l1 - lt) <= 0.0 && l0 != l1) return s0 + (s1 - s0) * (lt - l0) / (l1 - l0);
  }
  return NAN;
}

}  // namespace ajr
