// Link partner: PRBS payload, marker blocks and the partner's lane map
#include <algorithm>
#include <cstring>
#include <stdexcept>

#include "ajr_model.h"

namespace ajr {

BuildConfig shipped_build() { return BuildConfig{}; }

BuildConfig small_build(int lanes, int p, int taps) {
  BuildConfig cfg;
  cfg.lanes = lanes;
  cfg.p = p;
  cfg.taps = taps;
  cfg.pre = taps >= 12 ? 3 : 2;
  cfg.k = p >= 64 ? 16 : p / 4;
  return cfg;
}

int symbol_level(uint8_t bits) {
  static const int level[4] = {-3, -1, 3, 1};
  return level[bits & 3];
}

uint8_t marker_crc(uint8_t lane_id, uint8_t sequence) {
  uint32_t message = (uint32_t(lane_id & 0xF) << 8) | sequence;
  uint8_t crc = 0xFF;
  for (int i = 11; i >= 0; --i) {
    int feedback = ((crc >> 7) & 1) ^ ((message >> i) & 1);
    crc = uint8_t(crc << 1);
    if (feedback) crc ^= 0x07;
  }
  return crc;
}

void marker_block(uint8_t lane_id, uint8_t sequence, int p, uint8_t* out) {
  uint32_t header = (kMarkerSync << 20) | (uint32_t(lane_id & 0xF) << 16) |
                    (uint32_t(sequence) << 8) | marker_crc(lane_id, sequence);
  for (int i = 0; i < kMarkerHeaderSymbols && i < p; ++i)
    out[i] = ((header >> (31 - i)) & 1) ? kSymP3 : kSymM3;
  for (int i = kMarkerHeaderSymbols; i < p; ++i) out[i] = (i % 2 == 0) ? kSymP3 : kSymM3;
}

Prbs31::Prbs31(uint32_t seed) : state_(seed & 0x7FFFFFFF) {
  if (state_ == 0) state_ = 1;
}

int Prbs31::bit() {
  int out = ((state_ >> 30) ^ (state_ >> 27)) & 1;
  state_ = ((state_ << 1) | out) & 0x7FFFFFFF;
  return out;
}

uint8_t Prbs31::symbol() {
  int high = bit();
  return uint8_t((high << 1) | bit());
}

Partner::Partner(const BuildConfig& cfg, uint64_t seed, int64_t first_marker_beat,
                 uint8_t first_sequence)
    : cfg_(cfg) {
  // Streams 0 to lanes - 1 are the logical lanes, stream `lanes` is idle
  for (int s = 0; s <= cfg.lanes; ++s)
    prbs_.emplace_back(uint32_t(seed * 0x9E3779B97F4A7C15ull >> 33) ^ uint32_t(0x1234567 * (s + 1)));
  history_.assign(size_t(cfg.lanes + 1) * kHistoryBeats * cfg.p, 0);
  for (int p = 0; p < cfg.phys(); ++p) map_.push_back({INT64_MIN, p, p < cfg.lanes ? p : -1});
  schedules_.push_back({INT64_MIN, first_marker_beat, first_sequence});
}

void Partner::send(int phys, int logical, int64_t from_beat) {
  map_.push_back({from_beat, phys, logical});
}

int Partner::sending(int phys, int64_t beat) const {
  int logical = -1;
  int64_t best = INT64_MIN;
  bool found = false;
  for (const auto& change : map_)
    if (change.phys == phys && change.from <= beat && (!found || change.from >= best)) {
      best = change.from;
      logical = change.logical;
      found = true;
    }
  return logical;
}

void Partner::damage_marker(int phys, int64_t beat, const std::vector<int>& symbols) {
  damage_.push_back({phys, beat, symbols});
}

void Partner::restart(int64_t at_beat, int64_t first_marker_beat, uint8_t first_sequence) {
  schedules_.push_back({at_beat, first_marker_beat, first_sequence});
}

const Partner::Schedule& Partner::schedule(int64_t beat) const {
  for (auto it = schedules_.rbegin(); it != schedules_.rend(); ++it)
    if (it->from <= beat) return *it;
  return schedules_.front();
}

bool Partner::is_marker(int64_t beat) const {
  const Schedule& s = schedule(beat);
  if (beat < s.first_marker) return false;
  return (beat - s.first_marker) % cfg_.marker_period == 0;
}

uint8_t Partner::sequence(int64_t beat) const {
  const Schedule& s = schedule(beat);
  return uint8_t(s.first_sequence + (beat - s.first_marker) / cfg_.marker_period);
}

int64_t Partner::marker_at_or_before(int64_t beat) const {
  for (int64_t b = beat; b > beat - 2 * cfg_.marker_period; --b)
    if (is_marker(b)) return b;
  return INT64_MIN;
}

uint8_t* Partner::slot(int stream, int64_t beat) {
  int64_t row = ((beat % kHistoryBeats) + kHistoryBeats) % kHistoryBeats;
  return &history_[(size_t(stream) * kHistoryBeats + row) * cfg_.p];
}

void Partner::generate(int64_t beat) {
  while (generated_ < beat) {
    int64_t b = ++generated_;
    bool marker = is_marker(b);
    for (int s = 0; s <= cfg_.lanes; ++s) {
      uint8_t* row = slot(s, b);
      if (marker) {
        marker_block(s < cfg_.lanes ? uint8_t(s) : kIdleLaneId, sequence(b), cfg_.p, row);
      } else {
        for (int k = 0; k < cfg_.p; ++k) row[k] = prbs_[s].symbol();
      }
    }
  }
}

uint8_t Partner::symbol(int phys, int64_t index) {
  if (index < 0) return uint8_t((index * 0x2545F491) >> 7) & 3;
  int64_t beat = index / cfg_.p;
  if (beat + kHistoryBeats / 2 <= generated_)
    throw std::runtime_error("partner: symbol requested from a beat no longer held");
  generate(beat);
  int logical = sending(phys, beat);
  int stream = logical < 0 ? cfg_.lanes : logical;
  uint8_t sent = slot(stream, beat)[index % cfg_.p];
  for (const Damage& d : damage_)
    if (d.phys == phys && d.beat == beat && is_marker(beat))
      for (int k : d.symbols)
        if (k == int(index % cfg_.p)) sent = sent == kSymP3 ? kSymM3 : kSymP3;
  return sent;
}

const uint8_t* Partner::payload(int logical, int64_t beat) {
  if (beat < 0 || beat + kHistoryBeats / 2 <= generated_) return nullptr;
  generate(beat);
  if (is_marker(beat)) return nullptr;
  return slot(logical, beat);
}

}  // namespace ajr
