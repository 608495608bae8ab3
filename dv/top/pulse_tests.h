// Short soft resets and signal-detect glitches under traffic, shot by shot
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"

namespace ajr {

// One pulse on one or two physical lanes: LANE_CTRL.SOFT_RESET held for
// `cycles` cycles by two APB writes, or adc_valid held low for `cycles`
struct PulseShot {
  enum Kind { soft_reset, glitch };
  Kind kind = soft_reset;
  std::vector<int> lanes;
  int cycles = 3;
  // First hit word against the ADC word that carries the first symbol of
  // one of the first lane's markers, or a random beat phase
  int marker_offset = kNoAim;
  // The same pulse again this many beats after the first, while the lane
  // is still down, or none
  int repeat_after = -1;
  static constexpr int kNoAim = 1 << 30;
};

// Runs pulses under its own monitor. Every beat of a hit lane that holds a
// symbol of a word from the pulse on must leave erased, the lane must stay
// erased until it has relocked and realigned, and it must then stay clean.
// No other lane may be erased or lose a lock.
template <class Dut>
class PulseRig {
 public:
  explicit PulseRig(Bench<Dut>& bench) : bench_(bench), cfg_(bench.cfg()) {
    bench.set_monitor([this] { watch(); });
  }
  ~PulseRig() { bench_.set_monitor(nullptr); }
  PulseRig(const PulseRig&) = delete;
  PulseRig& operator=(const PulseRig&) = delete;

  int shots() const { return shots_; }
  int failed_shots() const { return failed_shots_; }
  int64_t worst_return() const { return worst_return_; }

  void run(const PulseShot& shot) {
    Bench<Dut>& bench = bench_;
    const int phys = cfg_.phys();
    const int64_t period = cfg_.marker_period;
    ++shots_;
    int errors_before = bench.errors();
    std::string label = describe(shot);

    // Every lane up, the spare included, before the shot
    uint32_t map = bench.read(reg::MAP_ACTIVE);
    int count = int(bench.read(reg::LANES_ACTIVE) & 0xF);
    bool ready = bench.wait_until(
        [&] {
          for (int p = 0; p < phys; ++p) {
            LaneStatus s = bench.status(p);
            if (!s.cdr_lock || !s.marker_lock || !s.aligned || s.failed) return false;
          }
          for (int l = 0; l < cfg_.lanes; ++l)
            if (l < count && bench.clean_streak(l) < 100) return false;
          return true;
        },
        3 * period);
    if (!ready) {
      shot_fail("%s: lanes not all locked and aligned before the shot", label.c_str());
      return;
    }

    int master = master_lane(bench.read(reg::MASTER_STATUS));
    for (int p = 0; p < phys; ++p) bench.write(reg::lane(p, reg::CNT_CTRL), 1);
    bench.write(reg::IRQ_STATUS, 0x7FFF);

    // The hit lanes, the logical lanes they carry, and their recovery bounds
    hits_.clear();
    bool master_hit = false;
    for (int p : shot.lanes) {
      Hit h;
      h.phys = p;
      int l = mapped_logical(map, cfg_.lanes, p);
      h.logical = l >= 0 && l < count ? l : -1;
      int delay = int(bench.read(reg::lane(p, reg::DESKEW)) & 0xFF);
      h.path = 41 + delay + 2 + 8;
      master_hit |= p == master;
      hits_.push_back(h);
    }
    hit_lane_.assign(phys, false);
    for (const Hit& h : hits_) hit_lane_[h.phys] = true;
    others_down_.assign(phys, 0);
    marker_beats_ = 0;
    erased_before_.clear();
    for (int l = 0; l < cfg_.lanes; ++l) erased_before_.push_back(bench.erased_beats(l));
    last_status_.clear();
    for (int p = 0; p < phys; ++p) last_status_.push_back(bench.status(p));
    active_ = true;

    // Random beat phase against the markers, or aimed at a marker word at
    // least 1,000 beats on. A soft reset's first word is the one after its
    // write completes.
    int64_t marker_word = -1;
    if (shot.marker_offset == PulseShot::kNoAim) {
      bench.run(int64_t(bench.rng()() % uint64_t(period)));
    } else {
      const int lane = hits_.front().phys;
      int64_t marker = bench.partner().marker_at_or_before(bench.cycle()) + period;
      int index = 0;
      while (true) {
        marker_word = adc_word_of_symbol(bench, lane, marker * cfg_.p, &index);
        if (marker_word >= bench.cycle() + 1000) break;
        marker += period;
      }
      int64_t lead = shot.kind == PulseShot::soft_reset ? 3 : 0;
      bench.run(marker_word + shot.marker_offset - lead - bench.cycle());
    }

    // The pulse
    int64_t start = bench.cycle(), end = start;
    uint32_t mid_status = 0;
    bool mid_read = false;
    if (shot.kind == PulseShot::soft_reset) {
      for (Hit& h : hits_) {
        bench.write(reg::lane(h.phys, reg::LANE_CTRL), 0x3F);
        h.first_word = bench.cycle();
        arm(h);
      }
      start = hits_.front().first_word;
      // Each write takes three cycles, and a long pulse has room for a
      // status read at least three cycles into it
      int gap = shot.cycles - 3 * int(hits_.size());
      if (gap >= 6) {
        bench.run(gap - 3);
        mid_status = bench.read(reg::lane(hits_.front().phys, reg::LANE_STATUS));
        mid_read = true;
      } else {
        bench.run(std::max(0, gap));
      }
      for (const Hit& h : hits_) bench.write(reg::lane(h.phys, reg::LANE_CTRL), 0x3E);
      end = bench.cycle();

      // A read of the lane's own page in the first cycle after its reset
      uint32_t control = bench.read(reg::lane(hits_.back().phys, reg::LANE_CTRL));
      if (control != 0x3E)
        shot_fail("%s: LANE_CTRL of lane %d read 0x%08X right after the soft reset", label.c_str(), hits_.back().phys,
                  control);
      if (hits_.size() == 1 && end - start != shot.cycles)
        shot_fail("%s: SOFT_RESET was set for %lld cycles", label.c_str(), (long long)(end - start));
    } else {
      for (Hit& h : hits_) {
        h.first_word = start;
        bench.force_signal_detect(h.phys, 0);
        arm(h);
      }
      bench.run(shot.cycles);
      for (const Hit& h : hits_) bench.force_signal_detect(h.phys, -1);
      end = bench.cycle();
    }

    // The good state must be low 59 beats after the first hit word, so that
    // every beat with a symbol of that word is erased whatever the lane's
    // delay. LANE_STATUS shows it one cycle late.
    const bool glitch = shot.kind == PulseShot::glitch;
    bench.run(std::max<int64_t>(0, start + kEarlyRead - bench.cycle()));
    for (const Hit& h : hits_) {
      uint32_t status = bench.read(reg::lane(h.phys, reg::LANE_STATUS));
      uint32_t clear = reg::ST_CDR | reg::ST_MARKER | reg::ST_ALIGNED | reg::ST_GOOD | (glitch ? 0 : reg::ST_FAILED);
      if ((status & clear) || (glitch && !(status & reg::ST_FAILED)) || bench.cycle() - start > 59)
        shot_fail("%s: LANE_STATUS 0x%05X of lane %d %lld cycles after the first hit word, expected no lock, "
                  "alignment or good state%s",
                  label.c_str(), status, h.phys, (long long)(bench.cycle() - start),
                  glitch ? " and failed set" : " and not failed");
    }

    if (shot.repeat_after > 0) {
      bench.run(std::max<int64_t>(0, start + shot.repeat_after - bench.cycle()));
      int64_t again = bench.cycle();
      if (shot.kind == PulseShot::soft_reset) {
        for (const Hit& h : hits_) bench.write(reg::lane(h.phys, reg::LANE_CTRL), 0x3F);
        again = bench.cycle();
        bench.run(std::max(0, shot.cycles - 3 * int(hits_.size())));
        for (const Hit& h : hits_) bench.write(reg::lane(h.phys, reg::LANE_CTRL), 0x3E);
      } else {
        for (const Hit& h : hits_) bench.force_signal_detect(h.phys, 0);
        bench.run(shot.cycles);
        for (const Hit& h : hits_) bench.force_signal_detect(h.phys, -1);
      }
      end = bench.cycle();
      if (hits_.size() == 1 && end - again != shot.cycles)
        shot_fail("%s: second pulse %lld cycles long", label.c_str(), (long long)(end - again));
    }

    // The seeded lock, the marker periods to relock and rejoin, and the
    // path to the output. A glitch also fails the lane, and a failed lane
    // writes no good marker, so it rejoins one marker later.
    const int periods = glitch ? 3 : 2;
    for (Hit& h : hits_) {
      h.end = end;
      h.deadline = end + kSeededLock + periods * period + h.path;
    }

    // A master taken down is replaced within 64 beats of its health
    // dropping, and a lane relocks no sooner than 256 beats
    bench.run(200);
    uint32_t master_status = bench.read(reg::MASTER_STATUS);
    int master_after = master_lane(master_status);
    if (master_hit && (master_after < 0 || hit_lane_[master_after]))
      shot_fail("%s: MASTER_STATUS 0x%08X 200 beats after the status read, with master lane %d hit", label.c_str(),
                master_status, master);
    if (!(master_status & 0x20)) shot_fail("%s: F not valid after the pulse (MASTER_STATUS 0x%08X)", label.c_str(),
                                           master_status);

    // Recovery, then a clean stretch to see that the hit lanes stay up
    int64_t last_deadline = 0;
    for (const Hit& h : hits_) last_deadline = std::max(last_deadline, h.deadline);
    bench.wait_until(
        [&] {
          return std::all_of(hits_.begin(), hits_.end(), [](const Hit& h) { return h.back >= 0; });
        },
        last_deadline + 1 - bench.cycle());
    bench.run(kCleanAfter);

    // Status and counters
    std::string report;
    for (const Hit& h : hits_) {
      char text[256];
      std::snprintf(text, sizeof text,
                    " lane %d (logical %d): erased from beat %lld to %lld, first required beat %lld, back %lld "
                    "beats after the pulse (deadline %lld), CDR lock back after %lld;",
                    h.phys, h.logical, (long long)h.first_erased_beat, (long long)h.last_erased_beat,
                    (long long)h.first_beat, (long long)(h.back < 0 ? -1 : h.back - end),
                    (long long)(h.deadline - end), (long long)(h.cdr_back < 0 ? -1 : h.cdr_back - end));
      report += text;
    }
    if (marker_word >= 0 && start != marker_word + shot.marker_offset)
      shot_fail("%s: first hit word %lld, aimed at %lld", label.c_str(), (long long)start,
                (long long)(marker_word + shot.marker_offset));
    check_status(shot, label, master_hit, mid_read, mid_status);
    active_ = false;
    bench.note("%s at cycle %lld:%s group marker beats %lld", label.c_str(), (long long)start, report.c_str(),
               (long long)marker_beats_);
    if (bench.errors() != errors_before) ++failed_shots_;
    std::fflush(stdout);
  }

 private:
  struct Hit {
    int phys = -1, logical = -1, path = 0;
    int64_t first_word = -1, first_beat = -1, end = -1, deadline = INT64_MAX;
    // Output beats of the logical lane, and lm_status edges since the pulse
    int64_t first_erased_beat = -1, last_erased_beat = -1, erased = 0;
    bool down = false, marker_fell = false, marker_back = false, cdr_fell = false, failed_seen = false;
    int64_t back = -1, cdr_back = -1;
    bool reported_early = false, reported_late = false, reported_again = false;
  };

  std::string describe(const PulseShot& shot) const {
    std::string text = shot.kind == PulseShot::soft_reset ? "soft reset" : "adc_valid low";
    text += " for " + std::to_string(shot.cycles) + " cycles on lane";
    if (shot.lanes.size() > 1) text += "s";
    for (size_t i = 0; i < shot.lanes.size(); ++i) text += (i ? " and " : " ") + std::to_string(shot.lanes[i]);
    if (shot.repeat_after > 0) text += ", again " + std::to_string(shot.repeat_after) + " beats later";
    if (shot.marker_offset != PulseShot::kNoAim)
      text += ", " + std::string(shot.marker_offset > 0 ? "+" : "") + std::to_string(shot.marker_offset) +
              " from a marker word";
    return text;
  }

  // The first partner beat that holds a symbol of the lane's first hit word.
  // A good state that is low 59 beats after a word erases every beat that
  // holds a symbol of it, and both checks lower it well within that.
  void arm(Hit& h) {
    int64_t symbol = std::llround(bench_.channel().sampling_position(h.phys, h.first_word,
                                                                     double(bench_.pi_phase(h.phys)), 0));
    h.first_beat = symbol / cfg_.p;
  }

  void shot_fail(const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    bench_.fail_check(format, text);
    if (bench_.errors() > 20) bench_.note("check failed: %s", text);
  }

  void watch() {
    Bench<Dut>& bench = bench_;
    if (!active_) return;
    const int64_t now = bench.cycle();
    Dut& dut = bench.dut();
    bool valid = dut.m_axis_tvalid;
    if (!valid && bench.group_seen()) ++marker_beats_;

    for (Hit& h : hits_) {
      if (h.first_word < 0) continue;
      LaneStatus s = bench.status(h.phys);
      const LaneStatus& was = last_status_[h.phys];
      if (was.marker_lock && !s.marker_lock) h.marker_fell = true;
      if (!s.marker_lock) h.marker_back = false;
      if (h.marker_fell && s.marker_lock) h.marker_back = true;
      if (was.cdr_lock && !s.cdr_lock) h.cdr_fell = true;
      if (!s.cdr_lock) h.cdr_back = -1;
      if (h.cdr_fell && s.cdr_lock && h.cdr_back < 0) h.cdr_back = now;
      h.failed_seen |= s.failed;

      if (h.logical < 0) {
        // An idle lane is back once it is locked and aligned again
        if (h.back < 0 && h.marker_fell && h.marker_back && s.aligned && s.cdr_lock && !s.failed) h.back = now;
      } else if (valid && bench.group_seen()) {
        int64_t beat = bench.next_output_beat() - 1;
        bool flagged = get_bits(dut.m_axis_tuser, h.logical, 1);
        if (flagged && h.back < 0) {
          if (!h.down) h.first_erased_beat = beat;
          h.down = true;
          h.last_erased_beat = beat;
          ++h.erased;
        } else if (flagged && !h.reported_again) {
          shot_fail("logical lane %d erased at beat %lld, after it came back %lld beats after the pulse", h.logical,
                    (long long)beat, (long long)(h.back - (h.first_word)));
          h.reported_again = true;
        } else if (!flagged && h.back < 0 && (h.down || beat >= h.first_beat)) {
          if (!h.down && !h.reported_early) {
            shot_fail("logical lane %d unflagged at beat %lld, which holds symbols of word %lld or later (first "
                      "such beat %lld)",
                      h.logical, (long long)beat, (long long)h.first_word, (long long)h.first_beat);
            h.reported_early = true;
          } else if (h.down) {
            // The first clean beat after the erasure: the lane must have
            // relocked and realigned since the pulse
            h.back = now;
            if (!h.marker_fell || !h.marker_back || !s.aligned || !s.cdr_lock)
              shot_fail("logical lane %d unflagged at beat %lld without a relock since the pulse (marker lock fell %d, "
                        "back %d, aligned %d, CDR lock %d)",
                        h.logical, (long long)beat, h.marker_fell, h.marker_back, s.aligned, s.cdr_lock);
          }
        }
      }
      if (h.back < 0 && now > h.deadline && !h.reported_late) {
        shot_fail("lane %d not back %lld beats after the pulse", h.phys, (long long)(now - h.first_word));
        h.reported_late = true;
      }
      if (h.back >= 0 && h.end >= 0) worst_return_ = std::max(worst_return_, h.back - h.end);
    }

    // Other lanes keep their locks and alignment
    for (int p = 0; p < cfg_.phys(); ++p) {
      LaneStatus s = bench.status(p);
      const LaneStatus& was = last_status_[p];
      if (!hit_lane_[p] && ((was.cdr_lock && !s.cdr_lock) || (was.marker_lock && !s.marker_lock) ||
                            (was.aligned && !s.aligned) || (!was.failed && s.failed)))
        ++others_down_[p];
      last_status_[p] = s;
    }
  }

  void check_status(const PulseShot& shot, const std::string& label, bool master_hit, bool mid_read,
                    uint32_t mid_status) {
    Bench<Dut>& bench = bench_;
    const char* name = label.c_str();
    const bool glitch = shot.kind == PulseShot::glitch;
    uint32_t map = bench.read(reg::MAP_ACTIVE);

    // Held in reset: no lock, alignment, good state, failure or alarm
    const uint32_t held = reg::ST_CDR | reg::ST_MARKER | reg::ST_ALIGNED | reg::ST_GOOD | reg::ST_FAILED |
                          reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM;
    if (mid_read && (mid_status & held))
      shot_fail("%s: LANE_STATUS 0x%05X of lane %d in its soft reset", name, mid_status, hits_.front().phys);

    for (const Hit& h : hits_) {
      if (!h.marker_fell) shot_fail("%s: lane %d kept its marker lock", name, h.phys);
      if (!h.cdr_fell) shot_fail("%s: lane %d kept its CDR lock", name, h.phys);
      if (h.cdr_back < 0 || h.cdr_back - h.end > kSeededLock)
        shot_fail("%s: lane %d took CDR lock again %lld beats after the pulse, beyond the seeded lock time of %lld",
                  name, h.phys, (long long)(h.cdr_back < 0 ? -1 : h.cdr_back - h.end), (long long)kSeededLock);
      // The health monitor fails an up lane whose signal detect is low, and
      // the soft reset restarts it in acquisition
      if (glitch && !h.failed_seen) shot_fail("%s: lane %d never shown failed on lm_status", name, h.phys);
      if (!glitch && h.failed_seen) shot_fail("%s: lane %d shown failed on lm_status", name, h.phys);
      if (h.logical >= 0 && !h.down) shot_fail("%s: logical lane %d never erased", name, h.logical);
    }

    uint32_t irq = bench.read(reg::IRQ_STATUS);
    for (int p = 0; p < cfg_.phys(); ++p) {
      uint32_t status = bench.read(reg::lane(p, reg::LANE_STATUS));
      uint32_t align_errors = bench.read(reg::lane(p, reg::CNT_ALIGN_ERR)) & 0xFFFF;
      uint32_t lock_losses = bench.read(reg::lane(p, reg::CNT_LOCK_LOSS)) & 0xFFFF;
      uint32_t erased = bench.read(reg::lane(p, reg::CNT_ERASED)) & 0xFFFF;
      int logical = mapped_logical(map, cfg_.lanes, p);
      int id = logical >= 0 ? logical : kIdleLaneId;
      const uint32_t up = reg::ST_SD | reg::ST_CDR | reg::ST_MARKER | reg::ST_ALIGNED | reg::ST_GOOD;
      const uint32_t down = reg::ST_FAILED | reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM | reg::ST_ACQ_TIMEOUT;
      if ((status & up) != up || (status & down) || reg::status_id(status) != id)
        shot_fail("%s: LANE_STATUS 0x%05X of lane %d after the shot, expected locked, aligned and good with ID %d",
                  name, status, p, id);
      bench.note("%s: lane %d counters since the shot: %u align errors, %u lock losses, %u erased beats", name, p,
                 align_errors, lock_losses, erased);

      const Hit* hit = nullptr;
      for (const Hit& h : hits_)
        if (h.phys == p) hit = &h;
      if (!hit) {
        if (others_down_[p])
          shot_fail("%s: lane %d lost a lock, its alignment or its health %lld times", name, p,
                    (long long)others_down_[p]);
        if (align_errors || lock_losses)
          shot_fail("%s: lane %d counted %u align errors and %u lock losses", name, p, align_errors, lock_losses);
        if (erased > marker_beats_)
          shot_fail("%s: lane %d counted %u erased beats, and the group had %lld marker beats", name, p, erased,
                    (long long)marker_beats_);
        continue;
      }
      // A glitch drops the marker lock while the deskew still holds the lane
      // aligned, so the group's next read drops it once. A soft reset clears
      // the alignment quietly unless it meets a read.
      if (glitch && align_errors != 1)
        shot_fail("%s: lane %d counted %u align errors, expected 1", name, p, align_errors);
      if (!glitch && align_errors > 1)
        shot_fail("%s: lane %d counted %u align errors, expected at most 1", name, p, align_errors);
      if (hit->logical >= 0) {
        int64_t seen = hit->erased;
        if (int64_t(erased) + kCounterSlack < seen || int64_t(erased) > seen + marker_beats_ + kCounterSlack)
          shot_fail("%s: lane %d counted %u erased beats, the output erased %lld", name, p, erased, (long long)seen);
      }
    }

    // Interrupt causes: 6 lane failed, 8 alignment drop, 12 group down,
    // 14 master change
    const bool any_logical = std::any_of(hits_.begin(), hits_.end(), [](const Hit& h) { return h.logical >= 0; });
    if (glitch && any_logical && !(irq & (1u << 6)))
      shot_fail("%s: IRQ_STATUS 0x%04X without lane failed", name, irq);
    if (!glitch && (irq & (1u << 6))) shot_fail("%s: IRQ_STATUS 0x%04X with lane failed", name, irq);
    if (glitch && !(irq & (1u << 8))) shot_fail("%s: IRQ_STATUS 0x%04X without alignment drop", name, irq);
    if (irq & (1u << 12)) shot_fail("%s: IRQ_STATUS 0x%04X with group down", name, irq);
    if (master_hit != bool(irq & (1u << 14)))
      shot_fail("%s: IRQ_STATUS 0x%04X, master change expected %d", name, irq, master_hit);

    for (int l = 0; l < cfg_.lanes; ++l) {
      bool hit = std::any_of(hits_.begin(), hits_.end(), [&](const Hit& h) { return h.logical == l; });
      int64_t delta = bench.erased_beats(l) - erased_before_[l];
      if (!hit && delta) shot_fail("%s: %lld beats of logical lane %d erased", name, (long long)delta, l);
    }
  }

  // Seeded lock target of the lock-time requirement, in beats
  static constexpr int64_t kSeededLock = 3000;
  static constexpr int64_t kCleanAfter = 600;
  static constexpr int64_t kEarlyRead = 48;
  // The counter and the output see a beat a few cycles apart
  static constexpr int64_t kCounterSlack = 16;

  Bench<Dut>& bench_;
  const BuildConfig& cfg_;
  std::vector<Hit> hits_;
  std::vector<bool> hit_lane_;
  std::vector<int64_t> others_down_, erased_before_;
  std::vector<LaneStatus> last_status_;
  int64_t marker_beats_ = 0;
  bool active_ = false;
  int shots_ = 0, failed_shots_ = 0;
  int64_t worst_return_ = 0;
};

// Lanes named by role when a shot starts, because the master moves
enum class PulseRole { payload, master, spare, payload_and_spare, two_payload };

template <class Dut>
std::vector<int> pulse_lanes(Bench<Dut>& bench, PulseRole role) {
  const BuildConfig& cfg = bench.cfg();
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  int master = master_lane(bench.read(reg::MASTER_STATUS));
  std::vector<int> payload;
  for (int l = cfg.lanes - 1; l >= 0; --l)
    if (mapped_phys(map, l) != master) payload.push_back(mapped_phys(map, l));
  int spare = -1;
  for (int p = 0; p < cfg.phys() && spare < 0; ++p)
    if (mapped_logical(map, cfg.lanes, p) < 0) spare = p;
  switch (role) {
    case PulseRole::payload:
      return {payload.at(0)};
    case PulseRole::master:
      return {master};
    case PulseRole::spare:
      return {spare};
    case PulseRole::payload_and_spare:
      return {payload.at(0), spare};
    case PulseRole::two_payload:
      return {payload.at(0), payload.size() > 1 ? payload[1] : spare};
  }
  return {};
}

struct PulsePlan {
  PulseShot::Kind kind;
  PulseRole role;
  int cycles;
  int marker_offset = PulseShot::kNoAim;
  int repeat_after = -1;
};

// The first +events= shots of the plan, or all of them
template <class Dut>
void run_plan(Bench<Dut>& bench, const TestArgs& args, const std::vector<PulsePlan>& plan) {
  if (!link_up(bench, 60000)) return;
  PulseRig<Dut> rig(bench);
  size_t shots = args.events > 0 ? std::min(plan.size(), size_t(args.events)) : plan.size();
  for (size_t i = 0; i < shots; ++i) {
    std::vector<int> lanes = pulse_lanes(bench, plan[i].role);
    if (std::find(lanes.begin(), lanes.end(), -1) != lanes.end()) {
      bench.fail("shot %zu: no lane for its role", i);
      return;
    }
    rig.run(PulseShot{plan[i].kind, lanes, plan[i].cycles, plan[i].marker_offset, plan[i].repeat_after});
  }
  bench.note("%d shots, %d with a failed check, longest return %lld beats after the pulse", rig.shots(),
             rig.failed_shots(), (long long)rig.worst_return());
}

// Soft resets of the shortest length that the APB allows (3 cycles, a
// setup and two access cycles per write) and longer, on a payload lane that
// is not the master and the spare, or (variant master) on whichever lane is
// the master at the time
template <class Dut>
void test_pulse_soft_reset(Bench<Dut>& bench, const TestArgs& args) {
  const PulseShot::Kind reset = PulseShot::soft_reset;
  PulseRole lane = args.variant == "master" ? PulseRole::master : PulseRole::payload;
  PulseRole spare = args.variant == "master" ? PulseRole::master : PulseRole::spare;
  run_plan(bench, args,
           {{reset, lane, 3}, {reset, spare, 3}, {reset, lane, 10}, {reset, lane, 4}, {reset, lane, 3},
            {reset, spare, 10}, {reset, lane, 5}});
}

// adc_valid low for 1, 2 and 3 cycles on a payload lane, the master and the
// spare, or (variant pair) on two lanes at once: two payload lanes where the
// build has two beside the master, and a payload lane with the spare
template <class Dut>
void test_pulse_glitch(Bench<Dut>& bench, const TestArgs& args) {
  const PulseShot::Kind glitch = PulseShot::glitch;
  if (args.variant == "pair") {
    run_plan(bench, args,
             {{glitch, PulseRole::two_payload, 1}, {glitch, PulseRole::payload_and_spare, 2},
              {glitch, PulseRole::two_payload, 3}, {glitch, PulseRole::payload_and_spare, 1},
              {glitch, PulseRole::two_payload, 2}, {glitch, PulseRole::payload_and_spare, 3}});
  } else {
    run_plan(bench, args,
             {{glitch, PulseRole::payload, 1}, {glitch, PulseRole::master, 1}, {glitch, PulseRole::spare, 1},
              {glitch, PulseRole::payload, 2}, {glitch, PulseRole::payload, 3}, {glitch, PulseRole::master, 2},
              {glitch, PulseRole::spare, 3}});
  }
}

// A glitch of one cycle and a soft reset of three whose first hit word is
// the word before, the word of and the word after the first symbol of one
// of a payload lane's markers
template <class Dut>
void test_pulse_marker(Bench<Dut>& bench, const TestArgs& args) {
  std::vector<PulsePlan> plan;
  for (int offset : {-1, 0, 1}) {
    plan.push_back({PulseShot::glitch, PulseRole::payload, 1, offset});
    plan.push_back({PulseShot::soft_reset, PulseRole::payload, 3, offset});
  }
  run_plan(bench, args, plan);
}

// A second pulse while the lane is still down: during its CDR acquisition
// (100 and 300 beats on) and after its CDR lock but before its marker lock
// (1,500 beats on)
template <class Dut>
void test_pulse_repeat(Bench<Dut>& bench, const TestArgs& args) {
  const int none = PulseShot::kNoAim;
  run_plan(bench, args,
           {{PulseShot::soft_reset, PulseRole::payload, 3, none, 100},
            {PulseShot::soft_reset, PulseRole::payload, 3, none, 1500},
            {PulseShot::glitch, PulseRole::payload, 1, none, 300},
            {PulseShot::glitch, PulseRole::payload, 1, none, 1500}});
}

// Random pulses: soft resets of 3 to 12 cycles and glitches of 1 to 3
// cycles on one lane or two, on any lane, the master and the spare included
template <class Dut>
void test_pulse_random(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  if (!link_up(bench, 60000)) return;
  PulseRig<Dut> rig(bench);
  std::mt19937_64 draw(args.seed * 0x9E3779B97F4A7C15ull + 23);
  int events = args.events ? args.events : 20;
  for (int e = 0; e < events; ++e) {
    PulseShot shot;
    shot.kind = draw() % 2 ? PulseShot::glitch : PulseShot::soft_reset;
    shot.cycles = shot.kind == PulseShot::glitch ? 1 + int(draw() % 3) : 3 + int(draw() % 10);
    int first = int(draw() % uint64_t(cfg.phys()));
    shot.lanes.push_back(first);
    if (shot.kind == PulseShot::glitch && draw() % 2) {
      int second = int(draw() % uint64_t(cfg.phys() - 1));
      shot.lanes.push_back(second >= first ? second + 1 : second);
    }
    rig.run(shot);
  }
  bench.note("%d shots, %d with a failed check, longest return %lld beats after the pulse", rig.shots(),
             rig.failed_shots(), (long long)rig.worst_return());
}

}  // namespace ajr
