// Model self-checks and floating-point link runs
#pragma once

#include <string>
#include <utility>
#include <vector>

#include "ajr_model.h"

namespace ajr {

struct FloatLinkResult {
  double ser = 1.0;
  int64_t errors = 0;
  int64_t symbols = 0;
  double final_phase_codes = 0.0;
  std::vector<double> taps;
};

bool check_marker_format(std::string& log);
// Code unwrapping of the step check against steps worked out by hand
bool check_phase_unwrap(std::string& log);
double mlse_ser(double alpha, double snr_db, int64_t symbols, uint64_t seed, int block = 16,
                int overlap = 8);
FloatLinkResult float_link_ser(const ChannelConfig& channel, int p, int64_t beats,
                               int64_t settle_beats, uint64_t seed, double ppm = 0.0,
                               double jitter_uipp = 0.0, double jitter_hz = 0.0);
// SNR in dB where a measured SER curve, sorted by SNR, crosses the target
double interpolate_snr(const std::vector<std::pair<double, double>>& curve, double target_ser);

}  // namespace ajr
