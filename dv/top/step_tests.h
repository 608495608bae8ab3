// Phase steps, step trains and relocks of one lane, shot by shot
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"

namespace ajr {

// One shot: changes of a lane's sampling offset in UI, at beats counted from
// the first, optionally aimed at a marker's ADC word or followed by a bank
// swap. A positive change makes the lane sample later in the partner's stream.
struct StepShot {
  std::string label;
  std::vector<std::pair<int, double>> steps;
  bool keep_lock = true;
  int marker_offset = kNoAim;
  int swap_after = -1;
  static constexpr int kNoAim = 1 << 30;
};

inline StepShot single_step(double ui, bool keep_lock) {
  char label[32];
  std::snprintf(label, sizeof label, "step %+.3f UI", ui);
  return StepShot{label, {{0, ui}}, keep_lock};
}

template <class Dut>
bool move_master(Bench<Dut>& bench, int target);

// Runs shots on one lane under its own monitor and checks each against the
// model's offsets and the recovery rules of the bonded output
template <class Dut>
class StepRig {
 public:
  StepRig(Bench<Dut>& bench, int lane, int logical, bool strict, bool is_master)
      : bench_(bench), cfg_(bench.cfg()), lane_(lane), logical_(logical), strict_(strict), is_master_(is_master) {
    delay_ = int(bench.read(reg::lane(lane, reg::DESKEW)) & 0xFF);

    // Every beat that holds a symbol of an ADC word has left the deskew
    // buffer 41 + delay + 2 beats after the word, and the 8 beats cover the
    // crossbar and output registers
    path_ = 41 + delay_ + 2 + 8;
    const int window = std::max(2, (32 + cfg_.k - 1) / cfg_.k);
    closed_eye_ = 3 + window + 2 + 1;

    // A check that restarts the hunt leaves the lane erased until it has
    // locked on two good markers and rejoined at the group's read
    kept_bound_ = closed_eye_ + 2 * int64_t(cfg_.marker_period) + path_;

    // After a CDR lock loss the lane acquires again seeded from F, then its
    // good state waits for a good marker at its locked position, which is
    // two markers away when the lane has slipped
    relock_bound_ = kSeededLock + 2 * int64_t(cfg_.marker_period) + path_;
    error_window_ = 256 + path_;

    for (int l = 0; l < cfg_.lanes; ++l) erased_seen_.push_back(bench.erased_beats(l));
    errors_seen_ = bench.lane_symbol_errors(logical);
    last_status_ = bench.status(lane);
    bench.set_monitor([this] { watch(); });
    bench.note("step rig on physical lane %d (logical %d%s), DESKEW %d, recovery bound %lld beats from the last step, "
               "%lld from a CDR lock loss, %s scoreboard",
               lane, logical, is_master ? ", CDR master" : "", delay_, (long long)kept_bound_,
               (long long)relock_bound_, strict ? "strict" : "counting");
  }
  ~StepRig() { bench_.set_monitor(nullptr); }
  StepRig(const StepRig&) = delete;
  StepRig& operator=(const StepRig&) = delete;

  int shots() const { return shots_; }
  int failed_shots() const { return failed_shots_; }
  int handoffs() const { return handoffs_; }

  void run(const StepShot& shot) {
    Bench<Dut>& bench = bench_;
    const int64_t period = cfg_.marker_period;
    const uint16_t bank_ctrl = reg::lane(lane_, reg::BANK_CTRL);
    ++shots_;
    int errors_before = bench.errors();
    // A step that takes the master down hands the role over, so it is moved
    // back before the next shot
    if (is_master_ && master_lane(bench.read(reg::MASTER_STATUS)) != lane_) {
      ++handoffs_;
      if (!move_master(bench, lane_)) return;
    }

    // Bank prepared with SW_OWN well ahead of the aimed commit
    uint32_t alpha = 0;
    int64_t write_beats = 0;
    if (shot.swap_after >= 0) {
      int64_t started = bench.cycle();
      bench.write(bank_ctrl, 1);
      write_beats = bench.cycle() - started;
      std::vector<double> taps = mmse_taps(ChannelConfig{}, cfg_.taps, cfg_.pre, 0.6);
      for (int j = 0; j < cfg_.taps; ++j)
        if (j != cfg_.pre)
          bench.write(reg::lane(lane_, uint16_t(reg::SHADOW_TAP + 4 * j)),
                      uint32_t(std::lround(taps[j] * 64.0)) & 0xFF);
      alpha = (bench.read(reg::lane(lane_, reg::ACTIVE_ALPHA)) & 0xFF) ^ 1u;
      bench.write(reg::lane(lane_, reg::SHADOW_ALPHA), alpha);
    }

    // First step: soon, or on the aimed word of a marker at least 1,500 beats on
    int64_t at = bench.cycle() + 1200;
    int marker_index = -1;
    int64_t marker_beat = -1;
    if (shot.marker_offset != StepShot::kNoAim) {
      marker_beat = bench.partner().marker_at_or_before(bench.cycle()) + period;
      while (marker_beat * cfg_.p < std::llround(bench.channel().sampling_position(
                                        lane_, bench.cycle() + 1500, double(bench.pi_phase(lane_)), 0)))
        marker_beat += period;
      at = adc_word_of_symbol(bench, lane_, marker_beat * cfg_.p, &marker_index) + shot.marker_offset;
    }
    uint32_t lock_losses = bench.read(reg::lane(lane_, reg::CNT_LOCK_LOSS)) & 0xFFFF;
    uint32_t bad_markers = bench.read(reg::lane(lane_, reg::CNT_BAD_MARKER)) & 0xFFFF;
    uint32_t align_errors = bench.read(reg::lane(lane_, reg::CNT_ALIGN_ERR)) & 0xFFFF;

    // The monitor applies each change in the cycle before its ADC word and
    // records from the first
    record_ = Record{};
    schedule_.clear();
    double net = 0.0;
    for (const auto& change : shot.steps) {
      schedule_.push_back({at + change.first, change.second});
      net += change.second;
    }
    next_change_ = 0;
    const int64_t last_step = schedule_.back().first;
    active_ = true;

    uint32_t held = shot.swap_after >= 0 ? bench.read(bank_ctrl) : 0;
    while (bench.cycle() < at - 512) bench.step();
    if (bench.cycle() > at - 512) bench.fail("%s: no room before the first step", shot.label.c_str());

    // Reference phase and the channel's own error rate before the shot
    int64_t quiet_errors = bench.lane_symbol_errors(logical_);
    double before = mean_phase(512);
    quiet_errors = bench.lane_symbol_errors(logical_) - quiet_errors;

    // Aimed commit: the swap takes effect on the word at the edge where the
    // write completes
    bool swapped = false;
    if (shot.swap_after >= 0) {
      int64_t target = last_step + shot.swap_after;
      int64_t start = target - (write_beats - 1);
      if ((held & (1u << 9)) || !(held & 1) || start < bench.cycle()) {
        bench.fail("%s: commit cannot be aimed at word %lld (BANK_CTRL 0x%08X, cycle %lld)", shot.label.c_str(),
                   (long long)target, held, (long long)bench.cycle());
      } else {
        while (bench.cycle() < start) bench.step();
        bench.write(bank_ctrl, 3);
        int64_t completed = bench.cycle() - 1;
        uint32_t after = bench.read(bank_ctrl);
        uint32_t active_alpha = bench.read(reg::lane(lane_, reg::ACTIVE_ALPHA)) & 0x1FF;
        swapped = completed == target && !(after & (1u << 9)) && ((after ^ held) & (1u << 8)) && active_alpha == alpha;
        if (!swapped)
          bench.fail("%s: swap aimed at word %lld completed at %lld, BANK_CTRL 0x%08X (0x%08X before), alpha 0x%X "
                     "(written 0x%X)",
                     shot.label.c_str(), (long long)target, (long long)completed, after, held, active_alpha, alpha);
      }
      bench.write(bank_ctrl, 0);
    }

    // Alarms are held until the marker lock rises again, so a read 1,000
    // beats on shows which check took the lane down
    while (bench.cycle() < last_step + 1000) bench.step();
    uint32_t alarms = bench.read(reg::lane(lane_, reg::LANE_STATUS)) & (reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM);

    // Deadline from the last step, or from the last lock loss once known
    auto deadline = [&] {
      int64_t d = last_step + kept_bound_;
      if (record_.last_fall >= 0) d = std::max(d, record_.last_fall + relock_bound_);
      return d;
    };
    while (bench.cycle() < deadline() + 1000 - 512) bench.step();
    double after = mean_phase(512);
    active_ = false;
    const int64_t limit = deadline();

    // Report
    const Record& r = record_;
    uint32_t status = bench.read(reg::lane(lane_, reg::LANE_STATUS));
    lock_losses = (bench.read(reg::lane(lane_, reg::CNT_LOCK_LOSS)) & 0xFFFF) - lock_losses;
    bad_markers = (bench.read(reg::lane(lane_, reg::CNT_BAD_MARKER)) & 0xFFFF) - bad_markers;
    align_errors = (bench.read(reg::lane(lane_, reg::CNT_ALIGN_ERR)) & 0xFFFF) - align_errors;
    const double moved = after - before;
    const double want = -64.0 * net;
    std::string aim;
    if (marker_beat >= 0) {
      char text[96];
      std::snprintf(text, sizeof text, ", %+d from the word of marker beat %lld (first symbol at %d)",
                    shot.marker_offset, (long long)marker_beat, marker_index);
      aim = text;
    }
    if (shot.swap_after >= 0) aim += swapped ? ", bank swapped " + std::to_string(shot.swap_after) + " beats later"
                                             : ", bank swap missed";
    bench.note("%s at beat %lld%s: code moved %+.2f (expected %+.0f), %d CDR lock falls (last %lld beats after the "
               "step, relocked after %lld), %d marker lock falls (marker lock back %lld and aligned %lld beats "
               "after the step), %lld beats erased (%lld to %lld after the step, deadline %lld), %lld wrong "
               "unflagged symbols in %lld beats after the step (%lld in the 512 before), worst beat %d there and %d "
               "elsewhere, other lanes erased %lld, counters: %u lock losses, %u bad markers, %u align errors, "
               "alarms 1,000 beats after the step:%s%s%s, LANE_STATUS 0x%05X",
               shot.label.c_str(), (long long)at, aim.c_str(), moved, want, r.falls,
               (long long)(r.last_fall < 0 ? -1 : r.last_fall - at), (long long)(r.relock_took),
               r.marker_falls, (long long)(r.marker_rise < 0 ? -1 : r.marker_rise - at),
               (long long)(r.aligned_rise < 0 ? -1 : r.aligned_rise - at), (long long)r.erased,
               (long long)(r.first_erased < 0 ? -1 : r.first_erased - at),
               (long long)(r.last_erased < 0 ? -1 : r.last_erased - at), (long long)(limit - at),
               (long long)r.window_errors, (long long)error_window_, (long long)quiet_errors, r.worst_near, r.worst_far,
               (long long)r.other_erased, lock_losses, bad_markers, align_errors,
               (alarms & reg::ST_PHASE_ALARM) ? " phase" : "", (alarms & reg::ST_QUALITY_ALARM) ? " quality" : "",
               alarms ? "" : " none", status);

    // The code follows the offset, or slips by one whole UI at most where
    // the shot may lose lock
    const char* name = shot.label.c_str();
    bool followed = std::fabs(moved - want) <= 4.0;
    bool slipped = std::fabs(std::fabs(moved - want) - 64.0) <= 4.0;
    if (!followed && !(slipped && !shot.keep_lock))
      shot_fail("%s: lane %d code moved %+.2f, expected %+.0f within 4%s", name, lane_, moved, want,
                 shot.keep_lock ? "" : " or one UI more or less");
    if (shot.keep_lock && r.falls)
      shot_fail("%s: lane %d lost CDR lock %d times on a step of at most a quarter UI", name, lane_, r.falls);
    if (r.falls && (r.relock_took < 0 || r.relock_took > kSeededLock))
      shot_fail("%s: lane %d took CDR lock again %lld beats after losing it, beyond the seeded lock time of %lld",
                 name, lane_, (long long)r.relock_took, (long long)kSeededLock);
    if (r.last_erased > limit)
      shot_fail("%s: logical lane %d erased %lld beats after the step, beyond its deadline of %lld", name, logical_,
                 (long long)(r.last_erased - at), (long long)(limit - at));
    if (strict_ && bench.clean_streak(logical_) < 900)
      shot_fail("%s: logical lane %d not clean over the end of the shot (streak %lld)", name, logical_,
                 (long long)bench.clean_streak(logical_));

    // At the operating SNR the channel leaves about one symbol in 10^4 wrong,
    // in error events of a few symbols, which gave up to 10 in the 512 beats
    // before a step. More than a word's worth in the window after a step is
    // the step's own transient leaving unflagged.
    if (!strict_ && r.window_errors > kWindowErrors)
      shot_fail("%s: %lld wrong symbols left unflagged on logical lane %d within %lld beats of the step", name,
                 (long long)r.window_errors, logical_, (long long)error_window_);

    // Other lanes are not involved, except that a master that lost lock or
    // moved by more than a quarter UI moves the common phase past their watch
    auto small = [](const std::pair<int, double>& change) { return std::fabs(change.second) <= 0.25; };
    bool others_free = !is_master_ || (r.falls == 0 && std::fabs(net) <= 0.25 &&
                                       std::all_of(shot.steps.begin(), shot.steps.end(), small));
    if (others_free && r.other_erased)
      shot_fail("%s: %lld beats of other lanes erased", name, (long long)r.other_erased);
    if (r.other_last_erased > limit)
      shot_fail("%s: another lane erased %lld beats after the step, beyond the deadline", name,
                 (long long)(r.other_last_erased - at));
    if (bench.errors() != errors_before) ++failed_shots_;
    std::fflush(stdout);
  }

  // The bench prints only its first 20 failures, and a sweep can pass that,
  // so every failure of a shot is also noted
  void shot_fail(const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    bench_.fail_check(format, text);
    if (bench_.errors() > 20) bench_.note("check failed: %s", text);
  }

  // Mean code of the lane over `beats`
  double mean_phase(int beats) {
    double sum = 0.0;
    for (int i = 0; i < beats; ++i) {
      bench_.step();
      sum += double(bench_.pi_phase(lane_));
    }
    return sum / beats;
  }

 private:
  struct Record {
    int falls = 0, marker_falls = 0, worst_near = 0, worst_far = 0;
    int64_t last_fall = -1, relock_took = -1, marker_rise = -1, aligned_rise = -1;
    int64_t erased = 0, first_erased = -1, last_erased = -1;
    int64_t other_erased = 0, other_last_erased = -1;
    int64_t window_errors = 0;
  };

  void watch() {
    Bench<Dut>& bench = bench_;
    const int64_t now = bench.cycle();
    while (active_ && next_change_ < schedule_.size() && schedule_[next_change_].first <= now + 1) {
      if (schedule_[next_change_].first != now + 1)
        bench.fail("offset change due at word %lld applied late", (long long)schedule_[next_change_].first);
      LaneFault& fault = bench.channel().fault(lane_);
      fault.jump_beat = 0;
      fault.jump_ramp_beats = 0;
      fault.jump_ui += schedule_[next_change_].second;
      ++next_change_;
    }
    LaneStatus s = bench.status(lane_);
    int64_t errors = bench.lane_symbol_errors(logical_);
    if (active_ && !schedule_.empty() && now >= schedule_.front().first) {
      Record& r = record_;
      if (last_status_.cdr_lock && !s.cdr_lock) {
        ++r.falls;
        r.last_fall = now;
        r.relock_took = -1;
      }
      if (!last_status_.cdr_lock && s.cdr_lock && r.last_fall >= 0 && r.relock_took < 0)
        r.relock_took = now - r.last_fall;
      if (last_status_.marker_lock && !s.marker_lock) {
        ++r.marker_falls;
        r.marker_rise = r.aligned_rise = -1;
      }
      if (r.marker_falls && !last_status_.marker_lock && s.marker_lock && r.marker_rise < 0) r.marker_rise = now;
      if (r.marker_falls && !last_status_.aligned && s.aligned && r.aligned_rise < 0) r.aligned_rise = now;
      for (int l = 0; l < cfg_.lanes; ++l) {
        int64_t delta = bench.erased_beats(l) - erased_seen_[l];
        if (!delta) continue;
        if (l == logical_) {
          r.erased += delta;
          if (r.first_erased < 0) r.first_erased = now;
          r.last_erased = now;
        } else {
          r.other_erased += delta;
          r.other_last_erased = now;
        }
      }
      int wrong = int(errors - errors_seen_);
      bool near = false;
      for (size_t i = 0; i < next_change_; ++i)
        near |= now >= schedule_[i].first && now < schedule_[i].first + error_window_;
      if (near) {
        r.window_errors += wrong;
        r.worst_near = std::max(r.worst_near, wrong);
      } else {
        r.worst_far = std::max(r.worst_far, wrong);
      }
    }
    for (int l = 0; l < cfg_.lanes; ++l) erased_seen_[l] = bench.erased_beats(l);
    errors_seen_ = errors;
    last_status_ = s;
  }

  // Seeded lock target of the lock-time requirement, in beats
  static constexpr int64_t kSeededLock = 3000;
  static constexpr int64_t kWindowErrors = 32;

  Bench<Dut>& bench_;
  const BuildConfig& cfg_;
  int lane_, logical_;
  bool strict_, is_master_;
  int delay_ = 0, path_ = 0, closed_eye_ = 0;
  int64_t kept_bound_ = 0, relock_bound_ = 0, error_window_ = 0;
  std::vector<std::pair<int64_t, double>> schedule_;
  size_t next_change_ = 0;
  bool active_ = false;
  Record record_;
  std::vector<int64_t> erased_seen_;
  int64_t errors_seen_ = 0;
  LaneStatus last_status_{};
  int shots_ = 0, failed_shots_ = 0, handoffs_ = 0;
};

// Master election moved onto `target`: PREF_MASTER and 200 beats of soft
// reset of the master. A mapped master is erased meanwhile, so the output
// is waited on until it is clean again.
template <class Dut>
bool move_master(Bench<Dut>& bench, int target) {
  const BuildConfig& cfg = bench.cfg();
  int old = master_lane(bench.read(reg::MASTER_STATUS));
  if (old == target) return true;
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  bench.write(reg::FREQ_CTRL, 0x800u | uint32_t(target));
  int logical = old >= 0 ? mapped_logical(map, cfg.lanes, old) : -1;
  if (old >= 0) {
    // With the setting write's ready in cycle c and the clearing write's in
    // c', the logical lane must be erased from the output beat of cycle c + 2
    // up to that of cycle c' + 1, because the output register takes the
    // lane's reset one cycle late
    bench.write(reg::lane(old, reg::LANE_CTRL), 0x3F);
    bench.run(1);
    if (logical >= 0) bench.set_must_erase(logical, true);
    bench.run(199);
    bench.write(reg::lane(old, reg::LANE_CTRL), 0x3E);
    if (logical >= 0) bench.end_must_erase(logical, 1);
  } else {
    bench.run(200);
  }
  bench.write(reg::FREQ_CTRL, 0x80F);
  int now = master_lane(bench.read(reg::MASTER_STATUS));
  bench.note("master moved from physical lane %d to %d", old, now);
  if (now != target) {
    bench.fail("master not moved onto physical lane %d (now %d)", target, now);
    return false;
  }
  // Below 25 dB a word is wrong too often for a clean streak of 1,000 beats,
  // so the counting scoreboard waits for 1,000 beats without an erasure
  const int64_t limit = 4 * int64_t(cfg.marker_period) + 8000;
  bool back;
  if (bench.strict()) {
    back = bench.wait_all_clean(1000, limit);
  } else {
    auto erased = [&] {
      int64_t sum = 0;
      for (int l = 0; l < cfg.lanes; ++l) sum += bench.erased_beats(l);
      return sum;
    };
    int64_t seen = erased(), quiet_from = bench.cycle();
    back = bench.wait_until(
        [&] {
          if (erased() != seen) {
            seen = erased();
            quiet_from = bench.cycle();
          }
          return bench.group_seen() && bench.cycle() - quiet_from >= 1000;
        },
        limit);
  }
  if (!back) {
    bench.fail("output not clean again after the master moved");
    return false;
  }
  return true;
}

// Link up at 26 dB, then the test's SNR, and the lane to step: the highest
// mapped lane that is not the master, or the master moved onto logical lane 0
template <class Dut>
bool step_setup(Bench<Dut>& bench, const TestArgs& args, bool on_master, int* lane, int* logical) {
  const BuildConfig& cfg = bench.cfg();
  bench.channel().set_snr(26.0);
  if (!link_up(bench, 60000)) return false;
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  if (on_master) {
    *logical = 0;
    *lane = mapped_phys(map, 0);
    if (!move_master(bench, *lane)) return false;
  } else {
    int master = master_lane(bench.read(reg::MASTER_STATUS));
    *logical = cfg.lanes - 1;
    while (*logical > 0 && mapped_phys(map, *logical) == master) --*logical;
    *lane = mapped_phys(map, *logical);
  }
  bench.set_strict(args.snr_db >= 25.0);
  if (args.snr_db != 26.0) {
    bench.channel().set_snr(args.snr_db);
    bench.run(2000);
  }
  return true;
}

template <class Dut>
void step_summary(Bench<Dut>& bench, const StepRig<Dut>& rig, int64_t symbols_before, int64_t errors_before,
                  double snr) {
  int64_t checked = bench.symbols_checked() - symbols_before, wrong = bench.symbol_errors() - errors_before;
  bench.note("%d shots, %d with a failed check, master moved back %d times; %lld of %lld payload symbols wrong "
             "(SER %.3g) at %.2f dB",
             rig.shots(), rig.failed_shots(), rig.handoffs(), (long long)wrong, (long long)checked,
             double(wrong) / double(std::max<int64_t>(1, checked)), snr);
}

// Steps of 0.125, 0.25 and 0.375 UI each way and back, on a payload lane
// that is not the master or (variant master) on the master moved onto a
// payload lane. A locked lane must ride steps of up to a quarter UI with its
// CDR lock kept (case V18 of the design review).
template <class Dut>
void test_step_sweep(Bench<Dut>& bench, const TestArgs& args) {
  int lane = -1, logical = -1;
  const bool on_master = args.variant == "master";
  if (!step_setup(bench, args, on_master, &lane, &logical)) return;
  int64_t symbols_before = bench.symbols_checked(), errors_before = bench.symbol_errors();
  StepRig<Dut> rig(bench, lane, logical, args.snr_db >= 25.0, on_master);
  for (double size : {0.125, 0.25, 0.375}) {
    bool keep = size <= 0.25;
    for (double sign : {+1.0, -1.0}) {
      rig.run(single_step(sign * size, keep));
      rig.run(single_step(-sign * size, keep));
    }
  }
  step_summary(bench, rig, symbols_before, errors_before, args.snr_db);
}

// Quarter-UI steps whose first stepped word is 2 before, on and 2 after the
// ADC word that carries the first symbol of one of the lane's markers, each
// followed by the step back aimed the same way
template <class Dut>
void test_step_marker(Bench<Dut>& bench, const TestArgs& args) {
  int lane = -1, logical = -1;
  if (!step_setup(bench, args, false, &lane, &logical)) return;
  int64_t symbols_before = bench.symbols_checked(), errors_before = bench.symbol_errors();
  StepRig<Dut> rig(bench, lane, logical, args.snr_db >= 25.0, false);
  for (int offset : {-2, 0, 2}) {
    for (double ui : {0.25, -0.25}) {
      StepShot shot = single_step(ui, true);
      shot.marker_offset = offset;
      shot.label += ", marker " + std::string(offset > 0 ? "+" : "") + std::to_string(offset);
      rig.run(shot);
    }
  }
  step_summary(bench, rig, symbols_before, errors_before, args.snr_db);
}

// Quarter-UI steps each followed by a software bank swap whose first word on
// the new bank comes 2, 12 and 48 beats after the first stepped word
template <class Dut>
void test_step_swap(Bench<Dut>& bench, const TestArgs& args) {
  int lane = -1, logical = -1;
  if (!step_setup(bench, args, false, &lane, &logical)) return;
  int64_t symbols_before = bench.symbols_checked(), errors_before = bench.symbol_errors();
  StepRig<Dut> rig(bench, lane, logical, args.snr_db >= 25.0, false);
  for (int after : {2, 12, 48}) {
    for (double ui : {0.25, -0.25}) {
      StepShot shot = single_step(ui, true);
      shot.swap_after = after;
      shot.label += ", swap +" + std::to_string(after);
      rig.run(shot);
    }
  }
  step_summary(bench, rig, symbols_before, errors_before, args.snr_db);
}

// Steps that come faster than the loop settles: a square wave of a quarter
// UI, staircases of eighth-UI steps each way and back, and quarter-UI steps
// taken back after 64 beats. No rule asks the lane to ride these, so only
// the integrity and recovery checks apply.
template <class Dut>
void test_step_train(Bench<Dut>& bench, const TestArgs& args) {
  int lane = -1, logical = -1;
  if (!step_setup(bench, args, false, &lane, &logical)) return;
  int64_t symbols_before = bench.symbols_checked(), errors_before = bench.symbol_errors();
  StepRig<Dut> rig(bench, lane, logical, args.snr_db >= 25.0, false);

  StepShot square{"square wave 0.25 UI, 16 beats", {}, false};
  for (int i = 0; i < 8; ++i) square.steps.push_back({16 * i, (i % 2) ? -0.25 : 0.25});
  rig.run(square);
  for (double sign : {+1.0, -1.0}) {
    StepShot up{sign > 0 ? "staircase 3 x +0.125 UI, 24 beats" : "staircase 3 x -0.125 UI, 24 beats", {}, false};
    StepShot down{sign > 0 ? "staircase 3 x -0.125 UI back" : "staircase 3 x +0.125 UI back", {}, false};
    for (int i = 0; i < 3; ++i) {
      up.steps.push_back({24 * i, sign * 0.125});
      down.steps.push_back({24 * i, -sign * 0.125});
    }
    rig.run(up);
    rig.run(down);
  }
  for (double ui : {0.25, -0.25}) {
    StepShot quick = single_step(ui, false);
    quick.label += " and back after 64 beats";
    quick.steps.push_back({64, -ui});
    rig.run(quick);
  }
  step_summary(bench, rig, symbols_before, errors_before, args.snr_db);
}

}  // namespace ajr
