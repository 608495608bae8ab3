// CDR master handoffs across a frequency step, with every change of F checked
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"

namespace ajr {

// FREQ_STATUS [21:0], signed, in 2^-16 code per beat
inline int64_t freq_field(uint32_t value) {
  int64_t f = int64_t(value & 0x3FFFFF);
  return f >= (int64_t(1) << 21) ? f - (int64_t(1) << 22) : f;
}

// F that carries a partner offset alone: every phase moves by P·δ UI per
// beat, downward for a fast partner
inline double freq_for_ppm(const BuildConfig& cfg, double ppm) { return -ppm * 1e-6 * cfg.p * 64.0 * 65536.0; }

// Master failure points against the step, or none
enum class HandoffTiming { start, middle, settled, second, late, none };

struct HandoffCase {
  HandoffTiming timing = HandoffTiming::start;
  const char* label = "start";
  double step_ppm = 100.0;
};

// +variant=TIMING:PPM, for example middle:-100
inline bool parse_handoff_case(const std::string& variant, HandoffCase& out) {
  std::string timing = variant.substr(0, variant.find(':'));
  const std::pair<const char*, HandoffTiming> names[] = {{"start", HandoffTiming::start},
                                                         {"middle", HandoffTiming::middle},
                                                         {"settled", HandoffTiming::settled},
                                                         {"second", HandoffTiming::second},
                                                         {"late", HandoffTiming::late},
                                                         {"none", HandoffTiming::none}};
  bool known = false;
  for (const auto& name : names)
    if (timing == name.first) {
      out.timing = name.second;
      out.label = name.first;
      known = true;
    }
  if (!known || variant.find(':') == std::string::npos) return false;
  char* end = nullptr;
  std::string ppm = variant.substr(variant.find(':') + 1);
  out.step_ppm = std::strtod(ppm.c_str(), &end);
  return end && *end == '\0' && out.step_ppm != 0.0;
}

template <class Dut>
class HandoffRig {
 public:
  static constexpr int64_t kClamp = 256;  // 1/256 code per beat
  static constexpr int64_t kHold = 64;
  // Cycles allowed at each end of the hold for the status and read registers
  static constexpr int64_t kEdge = 4;
  // The new master's first transfer lands 64 edges after the role changed.
  // Reads of other registers come between those of FREQ_STATUS, so the first
  // read that shows it may come up to four reads later.
  static constexpr int64_t kResume = kHold + kEdge + 12;

  HandoffRig(Bench<Dut>& bench, uint32_t map, int pref)
      : bench_(bench), cfg_(bench.cfg()), map_(map), pref_(pref) {
    down_.assign(cfg_.phys(), false);
    excused_.assign(cfg_.phys(), false);
    bad_.assign(cfg_.phys(), false);
    alarm_noted_.assign(cfg_.phys(), false);
    candidate_from_.assign(cfg_.phys(), -1);
    erased_.assign(cfg_.lanes, 0);
    window_errors_.assign(cfg_.lanes, 0);
    errors_seen_.assign(cfg_.lanes, 0);
    for (int l = 0; l < cfg_.lanes; ++l) errors_seen_[l] = bench.lane_symbol_errors(l);
    master_ = current_master();
    bench.set_monitor([this] { watch(); });
  }
  ~HandoffRig() { bench_.set_monitor(nullptr); }
  HandoffRig(const HandoffRig&) = delete;
  HandoffRig& operator=(const HandoffRig&) = delete;

  // Lane checks and the master's moves, every cycle from `from`
  void arm(int64_t from) { watch_from_ = from; }

  // The lane loses its signal at beat `at`, with signal detect 50 beats late
  // unless told otherwise
  void take_down(int phys, int64_t at, int detect_delay = 50) {
    down_[phys] = true;
    bench_.channel().fault(phys).loss_from = at;
    bench_.channel().fault(phys).detect_delay = detect_delay;
  }
  // Leaves `phys` out of the lane checks while its signal stays, for a lane
  // that the test itself disturbs
  void excuse(int phys) { excused_[phys] = true; }
  // Counts each checked lane's wrong symbols over `beats` from `from`
  void count_errors(int64_t from, int64_t beats) { windows_.push_back({from, from + beats}); }
  // Takes `phys` down 16 beats after it becomes master
  void take_down_when_master(int phys) { next_victim_ = phys; }
  // Prints every lane's phase against the common phase for 48 beats
  void trace_phases(int64_t from) { traces_.push_back(from); }

  // Register reads back to back, FREQ_STATUS seven times in eight
  void poll_for(int64_t beats) {
    poll_until([] { return false; }, beats);
  }
  bool poll_until(const std::function<bool()>& done, int64_t max_beats) {
    int64_t begin = bench_.cycle();
    while (bench_.cycle() - begin < max_beats) {
      if (done()) return true;
      poll_once();
    }
    return done();
  }

  int64_t freq() const { return reads_.empty() ? 0 : reads_.back().value; }
  int64_t freq_cycle() const { return reads_.empty() ? -1 : reads_.back().cycle; }
  size_t handoffs() const { return moves_.size(); }
  int master() const { return master_; }
  int64_t erased(int logical) const { return erased_[logical]; }
  bool surviving(int phys) const { return !down_[phys]; }
  bool checked(int phys) const { return !down_[phys] && !excused_[phys]; }
  int64_t window_errors(int logical) const { return window_errors_[logical]; }

  struct Move {
    int64_t cycle;
    int from, to;
  };
  struct Read {
    int64_t cycle, value;
  };
  const std::vector<Move>& moves() const { return moves_; }
  const std::vector<Read>& reads() const { return reads_; }

  // F must hold from each master's drop until 64 beats after the last drop
  // of a chain of drops each within 64 beats of the one before, and must
  // move again once a new master's first transfer lands. The settled case
  // leaves its own handoff out of that last check, since its new master's
  // integrator holds almost nothing. Returns a note per chain.
  std::string check_holds(bool settled, int64_t fail_at) {
    std::string summary;
    size_t i = 0;
    while (i < moves_.size()) {
      int64_t first = moves_[i].cycle, last = first;
      int to = moves_[i].to;
      size_t j = i + 1;
      for (; j < moves_.size() && moves_[j].cycle <= last + kHold; ++j) {
        last = moves_[j].cycle;
        to = moves_[j].to;
      }
      i = j;
      int64_t from = first + kEdge, until = last + kHold - kEdge;

      const Read* held = nullptr;
      int moved = 0;
      for (const Read& r : reads_) {
        if (r.cycle < from || r.cycle > until) continue;
        if (!held) {
          held = &r;
          continue;
        }
        if (r.value != held->value && moved++ < 5)
          bench_.fail("F moved from %lld to %lld at cycle %lld, %lld beats after the first master drop at %lld and "
                      "%lld after the last at %lld, inside the hold of %lld beats",
                      (long long)held->value, (long long)r.value, (long long)r.cycle, (long long)(r.cycle - first),
                      (long long)first, (long long)(r.cycle - last), (long long)last, (long long)kHold);
      }
      if (!held) {
        bench_.fail("no FREQ_STATUS read fell inside the hold after the handoff at cycle %lld", (long long)first);
        continue;
      }

      // Extent of the held value, as seen by the reads
      int64_t seen_to = held->cycle, resumed = -1;
      for (const Read& r : reads_) {
        if (r.cycle < held->cycle) continue;
        if (r.value != held->value) {
          resumed = r.cycle - last;
          break;
        }
        seen_to = r.cycle;
      }
      bool resume = to >= 0 && !(settled && first >= fail_at);
      if (resume && (resumed < 0 || resumed > kResume))
        bench_.fail("F did not move again within %lld beats of the master drop at cycle %lld that left lane %d "
                    "master (moved after %lld)",
                    (long long)kResume, (long long)last, to, (long long)resumed);
      summary += " [" + std::to_string(first) + (last != first ? ".." + std::to_string(last) : "") + " to lane " +
                 std::to_string(to) + ": held " + std::to_string(seen_to - first) + ", moved again " +
                 std::to_string(resumed) + " after the last drop]";
    }
    return summary;
  }

  int64_t widest_step() const { return widest_step_; }
  int64_t widest_rate_x100() const { return widest_rate_x100_; }
  int64_t bad_cycles() const { return bad_cycles_; }
  int64_t widest_phase() const { return widest_phase_; }
  int64_t wrong_words() const { return wrong_words_; }
  int64_t lost_words() const { return lost_words_; }
  // Most wrong symbols in one unflagged word of a checked lane
  int worst_word() const { return worst_word_; }

 private:
  int current_master() const {
    int found = -1, count = 0;
    for (int p = 0; p < cfg_.phys(); ++p)
      if (bench_.status(p).master) {
        found = p;
        ++count;
      }
    return count > 1 ? -2 : found;
  }

  // Healthy in the election's sense, as far as lm_status shows it
  bool candidate(int p) const {
    LaneStatus s = bench_.status(p);
    return !down_[p] && s.signal_detect && s.cdr_lock && !s.failed;
  }

  void watch() {
    const int64_t now = bench_.cycle();
    if (watch_from_ < 0 || now < watch_from_) return;
    Dut& dut = bench_.dut();

    // Master moves against the election rule
    int master = current_master();
    if (master == -2) {
      if (!two_masters_) bench_.fail("more than one lane shows the master flag on lm_status");
      two_masters_ = true;
    } else if (master != master_) {
      moves_.push_back({now, master_, master});
      bench_.note("master moved from physical lane %d to %d", master_, master);
      // QUALITY_ALARM also takes a lane out of the election but shows only in
      // LANE_STATUS, so a lane that lm_status still shows healthy is read soon
      // after and must show the alarm: the master left, and every lane that the
      // election ranks above the new master
      if (master_ >= 0 && !down_[master_]) unconfirmed_.push_back({now, master_, master_, master});
      std::vector<int> order;
      if (pref_ >= 0 && pref_ < cfg_.phys()) order.push_back(pref_);
      for (int p = 0; p < cfg_.phys(); ++p)
        if (p != pref_) order.push_back(p);
      for (int p : order) {
        if (p == master) break;
        if (candidate(p) && p != master_) unconfirmed_.push_back({now, p, master_, master});
      }
      master_ = master;
      if (master >= 0 && master == next_victim_ && !down_[master]) take_down(master, now + 16);
    }

    for (int p = 0; p < cfg_.phys(); ++p) {
      if (!candidate(p)) {
        candidate_from_[p] = -1;
      } else if (candidate_from_[p] < 0) {
        candidate_from_[p] = now;
      }
    }

    // Phases against the common phase, from their values at the step
    if (base_.empty())
      for (int p = 0; p < cfg_.phys(); ++p) base_.push_back(bench_.pi_phase(p) - bench_.ref_phase());
    std::string line;
    for (int p = 0; p < cfg_.phys(); ++p) {
      int64_t moved = bench_.pi_phase(p) - bench_.ref_phase() - base_[p];
      if (checked(p)) widest_phase_ = std::max<int64_t>(widest_phase_, std::llabs(moved));
      line += " " + std::to_string(moved);
    }
    bool tracing = false;
    for (int64_t from : traces_) tracing |= now >= from && now < from + 48;
    if (tracing) {
      // Sampling offset of each lane from the partner's symbol centres, in codes
      std::string offsets;
      for (int p = 0; p < cfg_.phys(); ++p) {
        double u = bench_.channel().sampling_position(p, now, double(bench_.pi_phase(p)), 0);
        offsets += " " + std::to_string(int(std::lround(64.0 * (u - std::round(u)))));
      }
      bench_.note("lanes against the common phase since the step (codes):%s, common phase %lld, sampling offsets "
                  "(codes):%s",
                  line.c_str(), (long long)bench_.ref_phase(), offsets.c_str());
    }

    // Surviving lanes stay up and mapped ones aligned
    for (int p = 0; p < cfg_.phys(); ++p) {
      if (!checked(p)) continue;
      LaneStatus s = bench_.status(p);
      bool mapped = mapped_logical(map_, cfg_.lanes, p) >= 0;
      bool up = s.signal_detect && s.cdr_lock && s.marker_lock && !s.failed && (!mapped || s.aligned);
      if (up) continue;
      ++bad_cycles_;
      if (!bad_[p])
        bench_.fail("surviving lane %d down on lm_status: signal %d cdr %d marker %d aligned %d failed %d", p,
                    s.signal_detect, s.cdr_lock, s.marker_lock, s.aligned, s.failed);
      bad_[p] = true;
    }

    // Unflagged words of every lane against the partner, counted for the
    // report, since the bench prints only its first failures
    if (dut.m_axis_tvalid) {
      int64_t beat = bench_.next_output_beat() - 1;
      for (int l = 0; l < cfg_.lanes && !bench_.partner().is_marker(beat); ++l) {
        if (get_bits(dut.m_axis_tuser, l, 1)) continue;
        const uint8_t* expected = bench_.partner().payload(l, beat);
        if (!expected) continue;
        int wrong = 0;
        for (int k = 0; k < cfg_.p; ++k)
          wrong += int(get_bits(dut.m_axis_tdata, (l * cfg_.p + k) * 2, 2)) != expected[k];
        if (wrong) ++wrong_words_;
        if (wrong > cfg_.p / 4) ++lost_words_;
        int p = mapped_phys(map_, l);
        if (p < cfg_.phys() && checked(p)) worst_word_ = std::max(worst_word_, wrong);
      }
    }

    // No erased beat on a surviving lane
    if (dut.m_axis_tvalid) {
      for (int l = 0; l < cfg_.lanes; ++l) {
        int p = mapped_phys(map_, l);
        if (p >= cfg_.phys() || !checked(p)) continue;
        if (!get_bits(dut.m_axis_tuser, l, 1)) continue;
        if (erased_[l]++ == 0)
          bench_.fail("logical lane %d (physical %d) erased although its lane survives", l, p);
      }
    }

    // Wrong symbols of the checked lanes inside the counting windows
    bool counting = false;
    for (const auto& window : windows_) counting |= now >= window.first && now < window.second;
    for (int l = 0; l < cfg_.lanes; ++l) {
      int64_t errors = bench_.lane_symbol_errors(l);
      int p = mapped_phys(map_, l);
      if (counting && p < cfg_.phys() && checked(p)) window_errors_[l] += errors - errors_seen_[l];
      errors_seen_[l] = errors;
    }
  }

  void poll_once() {
    if (!unconfirmed_.empty()) {
      Unconfirmed lane = unconfirmed_.front();
      unconfirmed_.erase(unconfirmed_.begin());
      uint32_t status = bench_.read(reg::lane(lane.phys, reg::LANE_STATUS));
      bool healthy = !(status & (reg::ST_QUALITY_ALARM | reg::ST_FAILED)) && (status & reg::ST_CDR);
      if (healthy && lane.master_status >= 0 && !idle_reported_) {
        // The lane may have turned healthy after the first read, so MASTER_STATUS
        // is read again now that the lane has been seen healthy
        uint32_t again = bench_.read(reg::MASTER_STATUS);
        if ((again & 0x30) != 0x30) {
          bench_.fail("MASTER_STATUS 0x%08X at cycle %lld and 0x%08X again now show no master or F not valid, while "
                      "lane %d is healthy by lm_status and by LANE_STATUS 0x%08X read between them",
                      uint32_t(lane.master_status), (long long)lane.cycle, again, lane.phys, status);
          idle_reported_ = true;
        }
      } else if (healthy && lane.master_status < 0) {
        bench_.fail("master moved from lane %d to %d at cycle %lld past lane %d, which is healthy by lm_status and "
                    "by LANE_STATUS 0x%08X read %lld beats later (PREF_MASTER %d)",
                    lane.from, lane.to, (long long)lane.cycle, lane.phys, status,
                    (long long)(bench_.cycle() - lane.cycle), pref_);
      }
      return;
    }
    ++polls_;
    if (polls_ % 8 != 0) {
      uint32_t value = bench_.read(reg::FREQ_STATUS);
      take_freq(bench_.cycle(), freq_field(value));
      return;
    }
    if ((polls_ / 8) % 2 == 1) {
      // No master, or F cleared, is right only while no lane is healthy, so
      // every lane that lm_status shows healthy is read for its quality alarm
      uint32_t status = bench_.read(reg::MASTER_STATUS);
      // A lane that has just become healthy may be elected a beat or two after
      // the register was read, so only lanes healthy for 8 beats count
      if ((status & 0x30) != 0x30 && watch_from_ >= 0 && bench_.cycle() >= watch_from_) {
        for (int p = 0; p < cfg_.phys(); ++p)
          if (candidate(p) && candidate_from_[p] >= 0 && bench_.cycle() - candidate_from_[p] >= 8)
            unconfirmed_.push_back({bench_.cycle(), p, -1, -1, status});
      }
      return;
    }

    // One surviving lane in turn, for the alarms that lm_status lacks
    for (int tries = 0; tries < cfg_.phys(); ++tries) {
      lane_turn_ = (lane_turn_ + 1) % cfg_.phys();
      if (checked(lane_turn_)) break;
    }
    int p = lane_turn_;
    if (!checked(p)) return;
    uint32_t status = bench_.read(reg::lane(p, reg::LANE_STATUS));
    const uint32_t down_bits = reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM | reg::ST_FAILED;
    if (watch_from_ < 0 || bench_.cycle() < watch_from_ || !checked(p) || !(status & down_bits)) return;
    if (!bad_[p]) bench_.fail("surviving lane %d shows an alarm or failure (LANE_STATUS 0x%08X)", p, status);
    if (!alarm_noted_[p])
      bench_.note("first LANE_STATUS of surviving lane %d with an alarm or failure: 0x%08X (phase alarm %d, "
                  "quality alarm %d, failed %d, CDR lock %d)",
                  p, status, int(status >> 16 & 1), int(status >> 17 & 1), int(status >> 4 & 1), int(status >> 1 & 1));
    alarm_noted_[p] = true;
    bad_[p] = true;
  }

  void take_freq(int64_t cycle, int64_t value) {
    if (!reads_.empty()) {
      const Read& last = reads_.back();
      int64_t beats = cycle - last.cycle;
      int64_t change = std::llabs(value - last.value);
      widest_step_ = std::max(widest_step_, change);
      if (beats > 0) widest_rate_x100_ = std::max(widest_rate_x100_, 100 * change / beats);
      if (change > kClamp * beats && clamp_failures_++ < 5)
        bench_.fail("F moved by %lld in %lld beats, beyond 256 a beat (%lld to %lld)", (long long)change,
                    (long long)beats, (long long)last.value, (long long)value);
    }
    if (std::llabs(value) > 4 * 65536 && !beyond_)
      bench_.fail("F is %lld, beyond the 4 codes a beat that it is kept within", (long long)value);
    beyond_ |= std::llabs(value) > 4 * 65536;
    reads_.push_back({cycle, value});
  }

  Bench<Dut>& bench_;
  const BuildConfig& cfg_;
  uint32_t map_;
  int pref_;
  int master_ = -1;
  int next_victim_ = -1;
  int64_t watch_from_ = -1, widest_phase_ = 0, wrong_words_ = 0, lost_words_ = 0;
  std::vector<int64_t> base_, traces_, candidate_from_;
  struct Unconfirmed {
    int64_t cycle;
    int phys, from, to;
    int64_t master_status = -1;  // the MASTER_STATUS read that raised the check, or -1 for a move
  };
  std::vector<Unconfirmed> unconfirmed_;
  std::vector<bool> down_, excused_, bad_, alarm_noted_;
  std::vector<int64_t> erased_, window_errors_, errors_seen_;
  std::vector<std::pair<int64_t, int64_t>> windows_;
  std::vector<Move> moves_;
  std::vector<Read> reads_;
  int64_t polls_ = 0;
  int lane_turn_ = 0;
  int64_t widest_step_ = 0, widest_rate_x100_ = 0, bad_cycles_ = 0;
  int clamp_failures_ = 0, worst_word_ = 0;
  bool two_masters_ = false, idle_reported_ = false, beyond_ = false;
};

// Waits until every lane is CDR- and marker-locked and no logical lane has
// been erased for `quiet` beats
template <class Dut>
bool settle_lanes(Bench<Dut>& bench, int64_t quiet, int64_t max_beats) {
  const BuildConfig& cfg = bench.cfg();
  auto erased = [&] {
    int64_t sum = 0;
    for (int l = 0; l < cfg.lanes; ++l) sum += bench.erased_beats(l);
    return sum;
  };
  int64_t seen = erased(), quiet_from = bench.cycle();
  return bench.wait_until(
      [&] {
        bool locked = true;
        for (int p = 0; p < cfg.phys(); ++p) locked &= bench.status(p).cdr_lock && bench.status(p).marker_lock;
        if (erased() != seen || !locked) {
          seen = erased();
          quiet_from = bench.cycle();
        }
        return bench.group_seen() && bench.cycle() - quiet_from >= quiet;
      },
      max_beats);
}

// Bring-up of the step tests: link up at 26 dB, the test's SNR, a master
// on a payload lane and every lane settled. Returns the master, or -1 after
// a failure.
template <class Dut>
int bring_up_for_step(Bench<Dut>& bench, const TestArgs& args, int64_t link_beats,
                      uint32_t& map) {
  const BuildConfig& cfg = bench.cfg();
  bench.channel().set_snr(26.0);
  if (!link_up(bench, link_beats)) return -1;
  bench.set_strict(args.snr_db >= 25.0);
  bench.channel().set_snr(args.snr_db);
  bench.run(2000);
  int master = master_lane(bench.read(reg::MASTER_STATUS));
  map = bench.read(reg::MAP_ACTIVE);
  if (master < 0) {
    bench.fail("no CDR master elected with the link up");
    return -1;
  }
  if (mapped_logical(map, cfg.lanes, master) < 0) {
    master = move_master_off_spare(bench, master, map);
    if (master < 0) return -1;
  }
  if (!settle_lanes(bench, 2000, 6 * int64_t(cfg.marker_period))) {
    bench.fail("lanes not all locked and unerased for 2,000 beats before the step");
    return -1;
  }
  return master;
}

// The CDR master loses its signal at one point of a frequency step of the
// partner: in the step's first beat, once F has made half its way, or once F
// has settled. In the fourth case the master falls in the step's first beat
// and the lane that takes over falls 16 beats after it does. Case none takes
// no lane down, and the master must then keep its role. Case late spreads the
// lanes' skews over up to 64 beats before the bring-up and takes the master
// down 100 to 300 beats after the step, drawn from the seed, and the watch
// then ends 3,000 beats after the failure with a master elected on another
// lane. The link comes up at
// 26 dB and then drops to the test's SNR. Every surviving lane must stay up
// with no erased beat from the step to the end, and at 19.45 dB no word may
// have more than a quarter of its symbols wrong, nor a lane more than 32
// wrong symbols just after the step or the failure. F is read over APB about
// every three beats and held to the clamp, the hold of 64 beats and the new
// master's transfer.
template <class Dut>
void test_master_handoff(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  HandoffCase hc;
  if (!parse_handoff_case(args.variant, hc)) {
    bench.fail("variant '%s' is not TIMING:PPM with TIMING start, middle, settled, second or none",
               args.variant.c_str());
    return;
  }

  std::mt19937_64 draw(args.seed * 0x9E3779B97F4A7C15ull + 23);
  if (hc.timing == HandoffTiming::late)
    for (int p = 0; p < cfg.phys(); ++p)
      bench.channel().set_skew(p, int(draw() % uint64_t(cfg.skew_beats * cfg.p)), double(draw() % 100) / 100.0);

  uint32_t map = 0;
  int master = bring_up_for_step(bench, args, 30000, map);
  if (master < 0) return;

  // The lane that takes over and falls in turn: the spare in the 2 + 1 build,
  // where no other payload lane would be left, else the highest other payload lane
  int second = -1;
  if (hc.timing == HandoffTiming::second) {
    if (cfg.lanes <= 2) {
      second = cfg.lanes;
    } else {
      for (int l = cfg.lanes - 1; l >= 0 && second < 0; --l)
        if (mapped_phys(map, l) != master) second = mapped_phys(map, l);
    }
    bench.write(reg::FREQ_CTRL, 0x800u | uint32_t(second));
  }
  int now_master = master_lane(bench.read(reg::MASTER_STATUS));
  if (now_master != master) {
    bench.fail("master moved from lane %d to %d before the step", master, now_master);
    return;
  }

  HandoffRig<Dut> rig(bench, map, second);
  rig.poll_for(256);
  const double f_start = double(rig.freq());
  const double f_target = freq_for_ppm(cfg, args.ppm + hc.step_ppm);
  const double span = f_target - f_start;
  auto progress = [&] { return (double(rig.freq()) - f_start) / span; };
  std::vector<int64_t> errors0(cfg.lanes);
  for (int l = 0; l < cfg.lanes; ++l) errors0[l] = bench.lane_symbol_errors(l);
  int64_t all_checked0 = bench.symbols_checked();

  const int64_t step_at = bench.cycle() + 20;
  bench.channel().set_frequency(args.ppm + hc.step_ppm, step_at);
  rig.arm(step_at);
  rig.trace_phases(step_at);
  bench.note("master lane %d, %s case, %+.0f ppm step at beat %lld, F %.0f towards %.0f", master, hc.label,
             hc.step_ppm, (long long)step_at, f_start, f_target);

  // The master's failure
  int64_t fail_at = -1;
  double fail_progress = 0.0;
  switch (hc.timing) {
    case HandoffTiming::start:
    case HandoffTiming::second:
      fail_at = step_at;
      if (second >= 0) rig.take_down_when_master(second);
      break;
    case HandoffTiming::late:
      fail_at = step_at + 100 + int64_t(draw() % 201);
      rig.poll_until([&] { return bench.cycle() >= fail_at - 4; }, 400);
      break;
    case HandoffTiming::middle:
      if (!rig.poll_until([&] { return progress() >= 0.5; }, 8000)) {
        bench.fail("F made %.2f of its way in 8,000 beats after the step", progress());
        return;
      }
      fail_at = bench.cycle() + 1;
      break;
    case HandoffTiming::settled:
    case HandoffTiming::none: {
      // Within 5% of the way for 2,048 beats in a row. F wanders by about
      // 1.5% of a 100 ppm step at P = 32 once settled, so 2% is too tight.
      int64_t inside_from = -1;
      bool settled = rig.poll_until(
          [&] {
            if (std::fabs(double(rig.freq()) - f_target) > 0.05 * std::fabs(span)) {
              inside_from = -1;
            } else if (inside_from < 0) {
              inside_from = bench.cycle();
            }
            return inside_from >= 0 && bench.cycle() - inside_from >= 2048;
          },
          30000);
      if (!settled) {
        bench.fail("F did not settle within 5%% of %.0f in 30,000 beats (F %lld)", f_target, (long long)rig.freq());
        return;
      }
      if (hc.timing == HandoffTiming::settled) fail_at = bench.cycle() + 1;
      break;
    }
  }
  // The lane that holds the role now falls, which is the first master
  // unless something before the failure has moved the role
  fail_progress = progress();
  if (fail_at >= 0 && rig.master() >= 0 && rig.master() != master) {
    bench.note("master is lane %d, not %d, when it is taken down", rig.master(), master);
    master = rig.master();
  }
  if (fail_at >= 0) rig.take_down(master, fail_at, hc.timing == HandoffTiming::late ? 0 : 50);

  // Wrong symbols of the surviving lanes after the step and the failure, over
  // the 256-beat transient that the step tests allow and the path to the output
  const int64_t error_window = 256 + 41 + cfg.deskew_depth + 2 + 8;
  rig.count_errors(step_at, error_window);
  if (fail_at > step_at) rig.count_errors(fail_at, error_window);
  auto erased_sum = [&] {
    int64_t sum = 0;
    for (int l = 0; l < cfg.lanes; ++l) sum += rig.erased(l);
    return sum;
  };
  const int64_t erased_before_fail = erased_sum();
  if (fail_at > step_at) rig.trace_phases(fail_at - 4);

  // Every handoff, then two marker periods
  size_t expected_moves = hc.timing == HandoffTiming::second ? 2 : hc.timing == HandoffTiming::none ? 0 : 1;
  if (!rig.poll_until([&] { return rig.handoffs() >= expected_moves; }, 2000)) {
    bench.fail("%zu master handoffs seen where %zu were expected", rig.handoffs(), expected_moves);
    return;
  }
  if (hc.timing == HandoffTiming::late) {
    rig.poll_for(std::max<int64_t>(0, fail_at + 3000 - bench.cycle()));
    int now_master = master_lane(bench.read(reg::MASTER_STATUS));
    if (now_master < 0 || now_master == master)
      bench.fail("no master on another lane 3,000 beats after lane %d fell (MASTER_STATUS shows %d)", master,
                 now_master);
  } else {
    rig.poll_for(2 * int64_t(cfg.marker_period));
  }
  if (hc.timing == HandoffTiming::none && rig.handoffs())
    bench.fail("master moved %zu times on a frequency step with no lane taken down", rig.handoffs());

  std::string holds = rig.check_holds(hc.timing == HandoffTiming::settled, fail_at);
  double f_end = double(rig.freq());
  if (std::fabs(f_end - f_target) > 0.05 * std::fabs(span) + 512)
    bench.fail("F ended at %.0f, not within 5%% of the step's way of %.0f", f_end, f_target);

  // At most 32 wrong symbols per lane in the windows, as in the step tests,
  // since the channel alone leaves about 9 there at 19.45 dB and P = 160
  std::string window_text;
  for (int l = 0; l < cfg.lanes; ++l) {
    int p = mapped_phys(map, l);
    if (p >= cfg.phys() || !rig.surviving(p)) continue;
    window_text += " " + std::to_string(l) + ":" + std::to_string(rig.window_errors(l));
    if (rig.window_errors(l) > 32)
      bench.fail("%lld wrong symbols left unflagged on surviving logical lane %d within %lld beats of the step or "
                 "the failure",
                 (long long)rig.window_errors(l), l, (long long)error_window);
  }

  // Report
  const int64_t origin = fail_at >= 0 ? fail_at : step_at;
  std::string moves;
  for (const auto& move : rig.moves())
    moves += " " + std::to_string(move.from) + "->" + std::to_string(move.to) + " at " +
             (move.cycle >= origin ? "+" : "") + std::to_string(move.cycle - origin);
  int64_t wrong = 0, checked = bench.symbols_checked() - all_checked0;
  std::string lanes;
  for (int l = 0; l < cfg.lanes; ++l) {
    int p = mapped_phys(map, l);
    if (p >= cfg.phys() || !rig.surviving(p)) continue;
    wrong += bench.lane_symbol_errors(l) - errors0[l];
    lanes += " " + std::to_string(l);
  }
  if (fail_at >= 0)
    std::printf("handoff %s %+.0f ppm at %.2f dB: master %d fell at beat %lld (step at %lld, F %.2f of its way), "
                "moves:%s\n",
                hc.label, hc.step_ppm, args.snr_db, master, (long long)fail_at, (long long)step_at, fail_progress,
                moves.c_str());
  else
    std::printf("frequency step %+.0f ppm at %.2f dB with no lane taken down: master %d, step at %lld, moves:%s\n",
                hc.step_ppm, args.snr_db, master, (long long)step_at, moves.c_str());
  std::printf("F: holds (first drop..last drop, in cycles):%s, widest change %lld between reads (%.2f a beat, clamp "
              "256), %zu reads, end %.0f against %.0f\n",
              holds.c_str(), (long long)rig.widest_step(), rig.widest_rate_x100() / 100.0, rig.reads().size(), f_end,
              f_target);
  std::printf("wrong symbols per surviving logical lane within %lld beats of the step and of the failure:%s, worst "
              "unflagged word of a surviving lane %d of %d symbols wrong\n",
              (long long)error_window, window_text.c_str(), rig.worst_word(), cfg.p);
  std::printf("surviving logical lanes%s: %lld erased beats (%lld from the %s on), %lld beats down on lm_status, "
              "%lld symbol errors "
              "among %lld payload symbols checked on every lane, widest move of a surviving lane against the "
              "common phase since the step %lld codes, unflagged words of any lane from the step with a wrong "
              "symbol %lld and with more than a quarter wrong %lld, %d check failures\n",
              lanes.c_str(), (long long)erased_sum(), (long long)(erased_sum() - erased_before_fail),
              fail_at >= 0 ? "failure" : "settling of F",
              (long long)rig.bad_cycles(), (long long)wrong, (long long)checked, (long long)rig.widest_phase(),
              (long long)rig.wrong_words(), (long long)rig.lost_words(), bench.errors());
}

// A quarter-UI step of one lane's sampling phase, and the step back three
// marker periods later, as the other lanes see it. The stepped lane is the
// highest payload lane that is not the master, or the master itself (variant
// master). No other lane may be erased, leave its CDR, marker or alignment
// lock, fail or show an alarm, and the scoreboard rules of the handoff tests
// apply to them. The stepped lane's own recovery is the phase step tests'.
template <class Dut>
void test_phase_step_others(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const bool on_master = args.variant == "master";
  if (!args.variant.empty() && !on_master) {
    bench.fail("variant '%s' is neither empty nor master", args.variant.c_str());
    return;
  }

  uint32_t map = 0;
  int master = bring_up_for_step(bench, args, 60000, map);
  if (master < 0) return;

  // Stepped lane
  int logical = mapped_logical(map, cfg.lanes, master);
  if (!on_master) {
    logical = cfg.lanes - 1;
    while (logical > 0 && mapped_phys(map, logical) == master) --logical;
  }
  const int lane = mapped_phys(map, logical);
  std::vector<uint32_t> losses(cfg.phys());
  for (int p = 0; p < cfg.phys(); ++p) losses[p] = bench.read(reg::lane(p, reg::CNT_LOCK_LOSS)) & 0xFFFF;

  HandoffRig<Dut> rig(bench, map, -1);
  rig.excuse(lane);
  rig.poll_for(256);
  const int64_t armed = bench.cycle();
  const int64_t stepped_erased0 = bench.erased_beats(logical);
  int64_t errors0 = bench.symbol_errors(), checked0 = bench.symbols_checked();
  rig.arm(armed);
  bench.note("stepping physical lane %d (logical %d%s) at %.2f dB, master %d", lane, logical,
             lane == master ? ", the master" : "", args.snr_db, master);

  // Steps, applied from the word sampled at `at`
  const int64_t error_window = 256 + 41 + cfg.deskew_depth + 2 + 8;
  LaneFault& fault = bench.channel().fault(lane);
  for (double ui : {0.25, -0.25}) {
    int64_t at = bench.cycle() + 1;
    bench.run(1);
    if (fault.jump_beat < 0) {
      fault.jump_beat = at;
      fault.jump_ramp_beats = 0;
      fault.jump_ui = ui;
    } else {
      fault.jump_ui += ui;
    }
    rig.count_errors(at, error_window);
    rig.trace_phases(at);
    bench.note("step %+.2f UI of lane %d at beat %lld", ui, lane, (long long)at);
    rig.poll_for(3 * int64_t(cfg.marker_period));
  }

  // Master moves and F. With no frequency change a new master may hold
  // nothing to transfer, so only the holds are checked.
  std::string holds = rig.check_holds(true, armed);
  if (!on_master && rig.handoffs())
    bench.fail("master moved %zu times on a step of lane %d, which is not the master", rig.handoffs(), lane);

  // Every other lane healthy at the end, with no lock loss counted on the way
  const uint32_t down_bits = reg::ST_FAILED | reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM;
  std::string ends;
  for (int p = 0; p < cfg.phys(); ++p) {
    uint32_t status = bench.read(reg::lane(p, reg::LANE_STATUS));
    uint32_t lost = ((bench.read(reg::lane(p, reg::CNT_LOCK_LOSS)) & 0xFFFF) - losses[p]) & 0xFFFF;
    char text[48];
    std::snprintf(text, sizeof text, " %d:0x%05X/%u", p, status, lost);
    ends += text;
    if (p == lane) continue;
    bool mapped = mapped_logical(map, cfg.lanes, p) >= 0;
    uint32_t up = reg::ST_SD | reg::ST_CDR | reg::ST_MARKER | reg::ST_GOOD | (mapped ? reg::ST_ALIGNED : 0u);
    if ((status & up) != up || (status & down_bits))
      bench.fail("lane %d shows LANE_STATUS 0x%05X at the end, expected locked and good without an alarm", p, status);
    if (lost) bench.fail("lane %d counted %u lock losses while lane %d stepped", p, lost, lane);
  }

  std::string window_text, erased_text;
  for (int l = 0; l < cfg.lanes; ++l) {
    int p = mapped_phys(map, l);
    if (p >= cfg.phys() || !rig.checked(p)) continue;
    window_text += " " + std::to_string(l) + ":" + std::to_string(rig.window_errors(l));
    erased_text += " " + std::to_string(l) + ":" + std::to_string(rig.erased(l));
    if (rig.window_errors(l) > 32)
      bench.fail("%lld wrong symbols left unflagged on logical lane %d within %lld beats of a step of lane %d",
                 (long long)rig.window_errors(l), l, (long long)error_window, lane);
  }

  // Report
  std::string moves;
  for (const auto& move : rig.moves())
    moves += " " + std::to_string(move.from) + "->" + std::to_string(move.to) + " at +" +
             std::to_string(move.cycle - armed);
  std::printf("phase step of lane %d (logical %d%s) by +0.25 and -0.25 UI at %.2f dB: stepped lane erased %lld "
              "beats, moves:%s, holds:%s\n",
              lane, logical, lane == master ? ", master" : "", args.snr_db,
              (long long)(bench.erased_beats(logical) - stepped_erased0), moves.c_str(), holds.c_str());
  std::printf("other logical lanes erased beats:%s, wrong symbols within %lld beats of each step:%s, worst unflagged "
              "word %d of %d symbols wrong, beats down on lm_status %lld, widest move against the common phase %lld "
              "codes\n",
              erased_text.c_str(), (long long)error_window, window_text.c_str(), rig.worst_word(), cfg.p,
              (long long)rig.bad_cycles(), (long long)rig.widest_phase());
  std::printf("LANE_STATUS and CNT_LOCK_LOSS counts since the first step:%s; unflagged words of any lane with a "
              "wrong symbol %lld and with more than a quarter wrong %lld, %lld of %lld payload symbols wrong, %d check "
              "failures\n",
              ends.c_str(), (long long)rig.wrong_words(), (long long)rig.lost_words(),
              (long long)(bench.symbol_errors() - errors0), (long long)(bench.symbols_checked() - checked0),
              bench.errors());
}

}  // namespace ajr
