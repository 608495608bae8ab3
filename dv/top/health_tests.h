// Quality hold and its limit, glitches under repair, threshold writes and signal detect
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"

namespace ajr {

// Payload lane that is not the master: the highest such logical lane
template <class Dut>
int payload_logical(Bench<Dut>& bench, uint32_t map) {
  int master = master_lane(bench.read(reg::MASTER_STATUS));
  int logical = bench.cfg().lanes - 1;
  while (logical > 0 && mapped_phys(map, logical) == master) --logical;
  return logical;
}

// Every lane locked, aligned and not failed, and every active lane clean
template <class Dut>
bool wait_lanes_up(Bench<Dut>& bench, int64_t max_beats) {
  const BuildConfig& cfg = bench.cfg();
  return bench.wait_until(
      [&] {
        for (int p = 0; p < cfg.phys(); ++p) {
          LaneStatus s = bench.status(p);
          if (!s.cdr_lock || !s.marker_lock || !s.aligned || s.failed) return false;
        }
        for (int l = 0; l < cfg.lanes; ++l)
          if (bench.clean_streak(l) < 200) return false;
        return true;
      },
      max_beats);
}

// A lane drops from 26 dB to a low SNR, where its error energy puts it in
// quality hold again and again with its CDR lock kept. LANE_STATUS is polled
// all the while, and a hold count kept from the polls bounds the design's
// own count: the upper bound counts every poll interval that touches the
// hold and is cleared only by a good run long enough to hold a whole marker
// period, the lower bound counts the intervals inside the hold and is
// cleared by any good run that could span one. The lane must be failed with
// QUALITY_TIMEOUT once the lower bound reaches QUALITY_LIMIT, and never
// before the upper bound has, and it must not be the master 200 beats into
// its first hold. With REPAIR_EN set a mapped lane's logical lane must then
// move onto the spare and leave clean, and an idle spare must fail with no
// request. Once its signal is clean again the lane must recover. The other
// lanes stay at 26 dB on the strict scoreboard and are never erased. The
// noisy lane fails a word with half its symbols wrong or more, as a shifted
// or foreign word has about three quarters wrong, because the channel alone
// leaves a few wrong there.
//
// The lane is a payload lane that is not the master at 16 dB, where the
// energy check fires often enough for the default QUALITY_LIMIT. Variant
// 17db takes 17.5 dB, where it fires only now and then, with QUALITY_LIMIT
// at 1,024, a quarter of a marker period, which one hold can reach. Variant
// master degrades the master, moved first onto logical lane 0 when it is the
// spare, and variant spare degrades the idle spare, both at 16 dB.
template <class Dut>
void test_quality_limit(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const int64_t period = cfg.marker_period;
  const std::string& variant = args.variant;
  if (!link_up(bench, 60000)) return;
  LinkManager& lm = bench.link_manager();
  lm.set_policy(LinkManager::Policy::accept, 40);
  const bool rare = variant == "17db";
  const double noisy_snr = rare ? 17.5 : 16.0;
  const uint32_t limit = rare ? 1024 : 0x3000;
  if (limit != 0x3000) bench.write(reg::QUALITY_LIMIT, limit);
  uint32_t limit_read = bench.read(reg::QUALITY_LIMIT);
  if (limit_read != limit) bench.fail("QUALITY_LIMIT reads 0x%08X, expected 0x%04X", limit_read, limit);
  bench.write(reg::IRQ_ENABLE, 0x7FFF);
  bench.write(reg::CTRL, 0x7);

  // The lane to degrade, and the spare that a repair takes
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  int logical = payload_logical(bench, map);
  if (variant == "master") {
    logical = mapped_logical(map, cfg.lanes, master_lane(bench.read(reg::MASTER_STATUS)));
    if (logical < 0) {
      logical = 0;
      if (!move_master(bench, mapped_phys(map, 0))) return;
    }
  }
  int lane = mapped_phys(map, logical);
  const int spare = unmapped_lane(bench, map);
  if (variant == "spare") {
    lane = spare;
    logical = -1;
  }
  bench.write(reg::IRQ_STATUS, 0x7FFF);
  std::vector<int64_t> erased_before;
  for (int l = 0; l < cfg.lanes; ++l) erased_before.push_back(bench.erased_beats(l));
  int64_t errors_before = logical >= 0 ? bench.lane_symbol_errors(logical) : 0;

  const double scale = std::pow(10.0, (args.snr_db - noisy_snr) / 20.0);
  if (logical >= 0) bench.set_wrong_allowed(logical, cfg.p / 2 - 1);
  bench.channel().fault(lane).noise_scale = scale;
  const int64_t degraded = bench.cycle();
  bench.note("physical lane %d (logical %d%s) down to %.1f dB (noise x%.3f), spare %d, QUALITY_LIMIT %u", lane, logical,
             lane == master_lane(bench.read(reg::MASTER_STATUS)) ? ", master" : "", noisy_snr, scale, spare, limit);

  // Locks on lm_status from the drop to the failure
  int cdr_falls = 0, marker_falls = 0;
  int64_t failed_at = -1;
  LaneStatus last = bench.status(lane);
  ScopedMonitor<Dut> monitor(bench, [&] {
    LaneStatus s = bench.status(lane);
    if (failed_at < 0) {
      if (last.cdr_lock && !s.cdr_lock) ++cdr_falls;
      if (last.marker_lock && !s.marker_lock) ++marker_falls;
      if (s.failed) failed_at = bench.cycle();
    }
    last = s;
  });

  // Hold count bounds from the polls
  const int64_t slack_per_hold = 8;
  int64_t count_high = 0, count_low = 0, holds = 0, held_beats = 0;
  int64_t good_since = -1, poll_at = bench.cycle(), first_hold = -1;
  bool was_held = false, reported_late = false, master_checked = false;
  uint32_t status = 0, failed_status = 0;
  const int64_t give_up = degraded + 4 * int64_t(limit) + 16 * period;
  while (failed_at < 0 && bench.cycle() < give_up) {
    status = bench.read(reg::lane(lane, reg::LANE_STATUS));
    const int64_t now = bench.cycle(), interval = now - poll_at;
    poll_at = now;
    if (status & reg::ST_FAILED) {
      failed_status = status;
      break;
    }
    const uint32_t hold_bits = reg::ST_CDR | reg::ST_MARKER | reg::ST_QUALITY_ALARM;
    bool held = (status & hold_bits) == hold_bits;
    if (held && !was_held) ++holds;
    if (held && first_hold < 0) first_hold = now;
    if (held || was_held) count_high += interval;
    if (held && was_held) {
      count_low += interval;
      held_beats += interval;
    }
    was_held = held;
    if (status & reg::ST_GOOD) {
      if (good_since < 0) good_since = now;
      if (now - good_since >= period - slack_per_hold) count_low = 0;
      if (now - good_since >= 2 * period + slack_per_hold) count_high = 0;
    } else {
      good_since = -1;
    }
    const int64_t slack = slack_per_hold * (holds + 2 + (now - degraded) / period);
    if (count_low > int64_t(limit) + slack && !reported_late) {
      bench.fail("lane %d held at least %lld beats in quality hold since its count could last clear, and not failed "
                 "(QUALITY_LIMIT %u)",
                 lane, (long long)count_low, limit);
      reported_late = true;
    }

    // A lane in quality hold is no master candidate
    if (held && !master_checked && first_hold >= 0 && now >= first_hold + 200) {
      master_checked = true;
      uint32_t master_status = bench.read(reg::MASTER_STATUS);
      bench.note("MASTER_STATUS 0x%08X %lld beats into the first hold", master_status,
                 (long long)(bench.cycle() - first_hold));
      if (master_lane(master_status) == lane || !(master_status & 0x20))
        bench.fail("MASTER_STATUS 0x%08X with lane %d in quality hold", master_status, lane);
    }
  }
  if (failed_at < 0) bench.run(4);
  bench.note("lane %d: %lld holds seen, about %lld beats held, failed on lm_status %lld beats after the drop with the "
             "hold count between %lld and %lld, %d CDR and %d marker lock falls before it",
             lane, (long long)holds, (long long)held_beats, (long long)(failed_at < 0 ? -1 : failed_at - degraded),
             (long long)count_low, (long long)count_high, cdr_falls, marker_falls);
  if (holds == 0) bench.fail("lane %d never seen in quality hold at %.1f dB", lane, noisy_snr);
  if (!master_checked) bench.note("the master was not read, as no hold lasted 200 beats");
  if (cdr_falls)
    bench.fail("lane %d lost CDR lock %d times at %.1f dB, so the hold rule never applied", lane, cdr_falls, noisy_snr);
  if (marker_falls)
    bench.fail("lane %d lost its marker lock %d times in quality hold with CDR lock", lane, marker_falls);
  if (failed_at < 0) {
    bench.fail("lane %d not failed within %lld beats of the drop (hold count between %lld and %lld, QUALITY_LIMIT %u)",
               lane, (long long)(give_up - degraded), (long long)count_low, (long long)count_high, limit);
    return;
  }
  if (count_high + slack_per_hold * (holds + 2) < int64_t(limit))
    bench.fail("lane %d failed with at most %lld beats of quality hold counted, QUALITY_LIMIT %u", lane,
               (long long)count_high, limit);
  if (!failed_status) failed_status = bench.read(reg::lane(lane, reg::LANE_STATUS));
  const uint32_t timeout_bits = reg::ST_FAILED | reg::ST_QUALITY_TIMEOUT;
  if ((failed_status & timeout_bits) != timeout_bits || (failed_status & reg::ST_ACQ_TIMEOUT))
    bench.fail("LANE_STATUS 0x%05X of lane %d at its failure, expected FAILED and QUALITY_TIMEOUT", failed_status,
               lane);
  uint32_t irq = bench.read(reg::IRQ_STATUS);
  if (!(irq & (1u << 6))) bench.fail("IRQ_STATUS 0x%04X without lane failed", irq);

  if (logical < 0) {
    // An idle spare is failed but not repaired
    bench.run(3000);
    if (!lm.requests().empty()) bench.fail("%zu requests for the failed idle spare", lm.requests().size());
    if (!bench.status(lane).failed) bench.fail("idle spare %d not failed on lm_status 3,000 beats on", lane);
  } else {
    // The repair onto the spare
    if (!bench.wait_until([&] { return !lm.requests().empty(); }, 2000)) {
      bench.fail("no remap request within 2,000 beats of the failure");
      return;
    }
    RemapRequest req = lm.requests().front();
    if (req.logical != logical || req.failed != lane || req.spare != spare)
      bench.fail("request (%d, %d, %d), expected (%d, %d, %d)", req.logical, req.failed, req.spare, logical, lane,
                 spare);
    bool moved = bench.wait_until([&] { return mapped_phys(bench.read(reg::MAP_ACTIVE), logical) == spare; }, 20000);
    bench.set_wrong_allowed(logical, -1);
    if (!moved) {
      bench.fail("logical lane %d not moved onto spare %d", logical, spare);
      return;
    }
    const int64_t moved_at = bench.cycle();
    bool clean = bench.wait_until([&] { return bench.clean_streak(logical) > 0; }, 4 * period);
    int64_t restored = bench.cycle() - failed_at;
    bench.note("logical lane %d moved onto lane %d %lld beats after the failure and clean %lld beats after it",
               logical, spare, (long long)(moved_at - failed_at), (long long)restored);
    if (!clean) bench.fail("logical lane %d not clean from spare %d", logical, spare);
    if (restored > 10000) bench.fail("repair took %lld beats from the failure, target 10,000", (long long)restored);
    irq = bench.read(reg::IRQ_STATUS);
    if (!(irq & (1u << 2))) bench.fail("IRQ_STATUS 0x%04X without repair done", irq);
    if (bench.read(reg::REPAIR_STATUS) & 1) bench.fail("repair still outstanding after the map moved");

    // The partner leaves the noisy lane
    bench.partner().send(lane, -1, bench.cycle() + 8);
    bench.run(3000);
    if (lm.requests().size() != 1) bench.fail("%zu requests, expected 1", lm.requests().size());
    bench.note("noisy logical lane %d: %lld wrong symbols counted before the repair", logical,
               (long long)(bench.lane_symbol_errors(logical) - errors_before));
  }
  for (int l = 0; l < cfg.lanes; ++l) {
    if (bench.clean_streak(l) < 2000) bench.fail("logical lane %d not clean over the last 2,000 beats", l);
    if (l != logical && bench.erased_beats(l) != erased_before[l])
      bench.fail("logical lane %d erased %lld beats", l, (long long)(bench.erased_beats(l) - erased_before[l]));
  }

  // Its signal clean again, the lane recovers, and QUALITY_TIMEOUT is set
  // only while FAILED is and clears with it
  bench.channel().fault(lane).noise_scale = 1.0;
  const int64_t cleaned = bench.cycle();
  int64_t recovered = -1;
  bool reported = false;
  while (recovered < 0 && bench.cycle() < cleaned + 6 * period) {
    status = bench.read(reg::lane(lane, reg::LANE_STATUS));
    if ((status & reg::ST_QUALITY_TIMEOUT) && !(status & reg::ST_FAILED) && !reported) {
      bench.fail("LANE_STATUS 0x%05X of lane %d: QUALITY_TIMEOUT without FAILED", status, lane);
      reported = true;
    }
    if (!(status & (reg::ST_FAILED | reg::ST_QUALITY_TIMEOUT))) recovered = bench.cycle();
  }
  if (recovered < 0)
    bench.fail("lane %d still failed %lld beats after its signal came back (LANE_STATUS 0x%05X)", lane,
               (long long)(6 * period), status);
  else
    bench.note("lane %d recovered %lld beats after its signal came back", lane, (long long)(recovered - cleaned));
}

// The hold count across a failure, with repair off: a payload lane at 16 dB
// with QUALITY_LIMIT at 2,048 is failed by the limit, recovers once its
// signal is clean, and is degraded again as soon as it reads recovered. Its
// count is not cleared by the failure or the recovery, only by a good run
// from one good marker to the next, so unless the lane has been good for a
// whole marker period by then, it must fail in the first cycle of its next
// hold. Variant off writes QUALITY_LIMIT as zero, and the lane must then stay
// marker-locked and never fail through more than twice the default limit of
// hold.
template <class Dut>
void test_quality_count(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const int64_t period = cfg.marker_period;
  const bool off = args.variant == "off";
  if (!link_up(bench, 60000)) return;
  const uint32_t limit = off ? 0 : 2048;
  bench.write(reg::QUALITY_LIMIT, limit);
  bench.write(reg::CTRL, 0x5);
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  const int logical = payload_logical(bench, map);
  const int lane = mapped_phys(map, logical);
  const double scale = std::pow(10.0, (args.snr_db - 16.0) / 20.0);
  const uint32_t hold_bits = reg::ST_CDR | reg::ST_MARKER | reg::ST_QUALITY_ALARM;
  bench.set_wrong_allowed(logical, cfg.p / 2 - 1);

  int64_t failed_at = -1;
  int marker_falls = 0;
  LaneStatus last = bench.status(lane);
  ScopedMonitor<Dut> monitor(bench, [&] {
    LaneStatus s = bench.status(lane);
    if (failed_at < 0 && s.failed) failed_at = bench.cycle();
    if (last.marker_lock && !s.marker_lock) ++marker_falls;
    last = s;
  });

  // Polls until the lane reads failed or the deadline, with the beats held
  auto hold_until_failed = [&](int64_t deadline, int64_t* first_hold, int64_t* held) {
    uint32_t status = 0;
    int64_t poll_at = bench.cycle();
    bool was_held = false;
    *first_hold = -1;
    *held = 0;
    while (bench.cycle() < deadline) {
      status = bench.read(reg::lane(lane, reg::LANE_STATUS));
      const int64_t now = bench.cycle();
      bool is_held = (status & hold_bits) == hold_bits;
      if (status & reg::ST_FAILED) {
        if (is_held && *first_hold < 0) *first_hold = now;
        break;
      }
      if (is_held && *first_hold < 0) *first_hold = now;
      if (is_held && was_held) *held += now - poll_at;
      was_held = is_held;
      poll_at = now;
    }
    return status;
  };

  bench.channel().fault(lane).noise_scale = scale;
  const int64_t degraded = bench.cycle();
  int64_t first_hold = -1, held = 0;
  if (off) {
    uint32_t status = hold_until_failed(degraded + 2 * 0x3000 + 2 * period, &first_hold, &held);
    bench.note("QUALITY_LIMIT 0: lane %d held about %lld beats in %lld, LANE_STATUS 0x%05X", lane, (long long)held,
               (long long)(bench.cycle() - degraded), status);
    if (status & reg::ST_FAILED) bench.fail("lane %d failed with QUALITY_LIMIT at zero", lane);
    if (held < 2 * 0x3000)
      bench.fail("lane %d held only %lld beats, too few to test the zero limit", lane, (long long)held);
    if (marker_falls) bench.fail("lane %d lost its marker lock %d times in quality hold", lane, marker_falls);
    bench.channel().fault(lane).noise_scale = 1.0;
    bench.set_wrong_allowed(logical, -1);
    if (!bench.wait_all_clean(1000, 3 * period))
      bench.fail("logical lane %d not clean once its signal came back", logical);
    return;
  }

  // The first failure and the recovery
  uint32_t status = hold_until_failed(degraded + 4 * int64_t(limit) + 8 * period, &first_hold, &held);
  if (!(status & reg::ST_FAILED) || !(status & reg::ST_QUALITY_TIMEOUT)) {
    bench.fail("lane %d not failed by the quality limit (LANE_STATUS 0x%05X, about %lld beats held)", lane, status,
               (long long)held);
    return;
  }
  bench.note("lane %d failed by the quality limit %lld beats after the drop, about %lld beats held", lane,
             (long long)(bench.cycle() - degraded), (long long)held);
  bench.channel().fault(lane).noise_scale = 1.0;
  const int64_t cleaned = bench.cycle();
  int64_t good_since = -1, recovered = -1;
  while (bench.cycle() < cleaned + 6 * period) {
    status = bench.read(reg::lane(lane, reg::LANE_STATUS));
    if (!(status & reg::ST_GOOD)) good_since = -1;
    if ((status & reg::ST_GOOD) && good_since < 0) good_since = bench.cycle();
    if (!(status & (reg::ST_FAILED | reg::ST_QUALITY_TIMEOUT))) {
      recovered = bench.cycle();
      break;
    }
  }
  if (recovered < 0) {
    bench.fail("lane %d still failed %lld beats after its signal came back (LANE_STATUS 0x%05X)", lane,
               (long long)(6 * period), status);
    return;
  }

  // Degraded again at once: the kept count fails it in its first hold
  failed_at = -1;
  bench.channel().fault(lane).noise_scale = scale;
  const int64_t again = bench.cycle();
  status = hold_until_failed(again + 4 * int64_t(limit) + 8 * period, &first_hold, &held);
  while (failed_at < 0 && bench.cycle() < again + 4 * int64_t(limit) + 8 * period) bench.step();
  const int64_t good_run = good_since < 0 ? 0 : again - good_since;
  bench.note("lane %d recovered %lld beats after its signal came back, good for %lld beats, degraded again: first "
             "hold read %lld beats on, failed on lm_status %lld beats on",
             lane, (long long)(recovered - cleaned), (long long)good_run,
             (long long)(first_hold < 0 ? -1 : first_hold - again),
             (long long)(failed_at < 0 ? -1 : failed_at - again));
  if (failed_at < 0 || first_hold < 0) {
    bench.fail("lane %d not held and failed again after it was degraded again", lane);
    return;
  }
  if (good_run >= period - 8)
    bench.note("the lane was good for a whole marker period before the second drop, so its count may have cleared");
  else if (failed_at > first_hold + 8)
    bench.fail("lane %d failed %lld beats after its first hold was read, with its count left at the limit", lane,
               (long long)(failed_at - first_hold));
  status = bench.read(reg::lane(lane, reg::LANE_STATUS));
  if ((status & (reg::ST_FAILED | reg::ST_QUALITY_TIMEOUT)) != (reg::ST_FAILED | reg::ST_QUALITY_TIMEOUT))
    bench.fail("LANE_STATUS 0x%05X of lane %d after the second failure, expected FAILED and QUALITY_TIMEOUT", status,
               lane);
  for (int l = 0; l < cfg.lanes; ++l)
    if (l != logical && bench.clean_streak(l) < 2000) bench.fail("logical lane %d not clean", l);
}

// One cycle of adc_valid low on a mapped lane with REPAIR_EN set. The health
// monitor fails the lane, the lane manager asks for the spare, and the
// repair must run to the end however soon the glitched lane relocks: the
// failed lane stays held, so its logical lane stays erased from the glitch
// until the map has moved onto the spare, and then leaves clean. Three shots
// on the 2 + 1 build: a payload lane that is not the master, the master or
// else logical lane 0, and the first shot's logical lane again on its new
// lane. After each repair the partner sends the idle stream on the failed
// lane, which must come back as the next spare.
template <class Dut>
class GlitchRepair {
 public:
  explicit GlitchRepair(Bench<Dut>& bench) : bench_(bench), cfg_(bench.cfg()) {}

  bool shot(int logical, const char* role) {
    Bench<Dut>& bench = bench_;
    LinkManager& lm = bench.link_manager();
    const int64_t period = cfg_.marker_period;
    if (!wait_lanes_up(bench, 4 * period)) {
      bench.fail("%s: lanes not all up before the glitch", role);
      return false;
    }
    uint32_t map = bench.read(reg::MAP_ACTIVE);
    const int lane = mapped_phys(map, logical);
    const int spare = unmapped_lane(bench, map);
    bench.write(reg::IRQ_STATUS, 0x7FFF);
    std::vector<int64_t> erased_before;
    for (int l = 0; l < cfg_.lanes; ++l) erased_before.push_back(bench.erased_beats(l));
    const size_t requests_before = lm.requests().size();
    std::vector<LaneStatus> last;
    for (int p = 0; p < cfg_.phys(); ++p) last.push_back(bench.status(p));
    std::vector<int> others_down(cfg_.phys(), 0);

    // Per cycle: the failed bit while held, the logical lane's output, and
    // the locks of the lanes not involved
    int64_t glitch = -1, failed_at = -1, failed_dropped = -1, first_unflagged = -1;
    ScopedMonitor<Dut> monitor(bench, [&] {
      const int64_t now = bench.cycle();
      for (int p = 0; p < cfg_.phys(); ++p) {
        LaneStatus s = bench.status(p);
        bool dropped = (last[p].cdr_lock && !s.cdr_lock) || (last[p].marker_lock && !s.marker_lock) ||
                       (!last[p].failed && s.failed);
        if (p != lane && p != spare && dropped) ++others_down[p];
        if (p == lane && glitch >= 0) {
          if (s.failed && failed_at < 0) failed_at = now;
          if (!s.failed && failed_at >= 0 && failed_dropped < 0) failed_dropped = now;
        }
        last[p] = s;
      }
      Dut& dut = bench.dut();
      if (glitch >= 0 && now > glitch + kEraseBy && dut.m_axis_tvalid && first_unflagged < 0 &&
          !get_bits(dut.m_axis_tuser, logical, 1))
        first_unflagged = now;
    });

    bench.run(int64_t(bench.rng()() % uint64_t(period)));
    glitch = bench.cycle();
    bench.force_signal_detect(lane, 0);
    bench.run(1);
    bench.force_signal_detect(lane, -1);

    bool requested = bench.wait_until([&] { return lm.requests().size() > requests_before; }, 2000);
    if (!requested) {
      bench.fail("%s: no remap request within 2,000 beats of the glitch on lane %d", role, lane);
      return false;
    }
    RemapRequest req = lm.requests()[requests_before];
    if (req.logical != logical || req.failed != lane || req.spare != spare)
      bench.fail("%s: request (%d, %d, %d), expected (%d, %d, %d)", role, req.logical, req.failed, req.spare, logical,
                 lane, spare);
    bool moved = bench.wait_until([&] { return mapped_phys(bench.read(reg::MAP_ACTIVE), logical) == spare; }, 20000);
    const int64_t moved_seen = bench.cycle();
    if (!moved) {
      bench.fail("%s: logical lane %d not moved onto spare %d within 20,000 beats", role, logical, spare);
      return false;
    }
    bool clean = bench.wait_until([&] { return bench.clean_streak(logical) >= 200; }, 4 * period);
    const int64_t took = bench.cycle() - 200 - glitch;
    uint32_t irq = bench.read(reg::IRQ_STATUS);
    uint32_t repair = bench.read(reg::REPAIR_STATUS);
    bench.note("%s: glitch on lane %d (logical %d) at cycle %lld, failed on lm_status %lld beats on, map moved onto "
               "lane %d by %lld, first unflagged beat %lld, clean from %lld beats on, IRQ_STATUS 0x%04X",
               role, lane, logical, (long long)glitch, (long long)(failed_at < 0 ? -1 : failed_at - glitch), spare,
               (long long)(moved_seen - glitch), (long long)(first_unflagged < 0 ? -1 : first_unflagged - glitch),
               (long long)took, irq);

    if (failed_at < 0) bench.fail("%s: lane %d never failed on lm_status after the glitch", role, lane);
    // The map read completes at most three cycles after the map moved, and
    // the output and lm_status follow the move within a few more
    const int64_t moved_by = moved_seen - 3 - kMapRead;
    if (failed_dropped >= 0 && failed_dropped < moved_by)
      bench.fail("%s: failed bit of lane %d fell %lld beats after the glitch, before the repair ended", role, lane,
                 (long long)(failed_dropped - glitch));
    if (first_unflagged >= 0 && first_unflagged < moved_by)
      bench.fail("%s: logical lane %d unflagged %lld beats after the glitch, before the map moved onto the spare", role,
                 logical, (long long)(first_unflagged - glitch));
    if (!clean) bench.fail("%s: logical lane %d not clean from the spare", role, logical);
    if (took > 10000) bench.fail("%s: repair took %lld beats from the glitch, target 10,000", role, (long long)took);
    if (!(irq & (1u << 6))) bench.fail("%s: IRQ_STATUS 0x%04X without lane failed", role, irq);
    if (!(irq & (1u << 2))) bench.fail("%s: IRQ_STATUS 0x%04X without repair done", role, irq);
    if (repair & 1) bench.fail("%s: REPAIR_STATUS 0x%08X, repair still outstanding", role, repair);
    if (lm.requests().size() != requests_before + 1)
      bench.fail("%s: %zu requests for one glitch", role, lm.requests().size() - requests_before);
    for (int l = 0; l < cfg_.lanes; ++l)
      if (l != logical && bench.erased_beats(l) != erased_before[l])
        bench.fail("%s: logical lane %d erased %lld beats", role, l,
                   (long long)(bench.erased_beats(l) - erased_before[l]));
    for (int p = 0; p < cfg_.phys(); ++p)
      if (others_down[p]) bench.fail("%s: lane %d lost a lock or failed %d times", role, p, others_down[p]);

    // The partner leaves the failed lane, which comes back as the spare
    bench.partner().send(lane, -1, bench.cycle() + 8);
    bool spare_back = bench.wait_until(
        [&] {
          LaneStatus s = bench.status(lane);
          return s.cdr_lock && s.marker_lock && s.marker_id == kIdleLaneId && !s.failed;
        },
        6 * period);
    if (!spare_back) bench.fail("%s: lane %d not back as an idle spare", role, lane);
    return moved && clean;
  }

 private:
  static constexpr int64_t kEraseBy = 59;
  static constexpr int64_t kMapRead = 8;
  Bench<Dut>& bench_;
  const BuildConfig& cfg_;
};

template <class Dut>
void test_glitch_repair(Bench<Dut>& bench, const TestArgs&) {
  if (!link_up(bench, 60000)) return;
  bench.link_manager().set_policy(LinkManager::Policy::accept, 40);
  bench.write(reg::IRQ_ENABLE, 0x7FFF);
  bench.write(reg::CTRL, 0x7);
  GlitchRepair<Dut> rig(bench);

  uint32_t map = bench.read(reg::MAP_ACTIVE);
  const int first = payload_logical(bench, map);
  if (!rig.shot(first, "payload lane")) return;
  map = bench.read(reg::MAP_ACTIVE);
  int master = master_lane(bench.read(reg::MASTER_STATUS));
  int second = master >= 0 ? mapped_logical(map, bench.cfg().lanes, master) : -1;
  if (second < 0) second = first == 0 ? std::min(1, bench.cfg().lanes - 1) : 0;
  if (!rig.shot(second, second >= 0 && mapped_phys(map, second) == master ? "master" : "logical lane 0")) return;
  rig.shot(first, "repaired lane again");
}

// Health thresholds written under traffic, each between values that leave a
// healthy lane alone, at random beats against the markers. No write may fire
// a check: no logical lane erased, no lock or alignment lost on lm_status,
// no failure, and no alarm in LANE_STATUS polled over the 64 beats after
// each write and read again before the next.
struct ThresholdWrite {
  uint16_t addr;
  uint32_t data;
  uint8_t strobe;
};

inline std::vector<ThresholdWrite> threshold_writes(const std::string& variant) {
  const uint16_t cfg = reg::HEALTH_CFG;
  if (variant == "mse")
    return {{reg::HEALTH_MSE, 0xFFFF, 0xF}, {reg::HEALTH_MSE, 0x0400, 0xF}, {reg::HEALTH_MSE, 0x0800, 0xF},
            {reg::HEALTH_MSE, 0xFF00, 0x2}, {reg::HEALTH_MSE, 0x0400, 0x2}};
  if (variant == "burst")
    return {{cfg, 0x14040008, 0xF}, {cfg, 0x14040F08, 0xF}, {cfg, 0x14040408, 0xF}, {cfg, 0x00000000, 0x2},
            {cfg, 0x00000400, 0x2}, {cfg, 0x14000408, 0xF}, {cfg, 0x00010000, 0x4}, {cfg, 0x000F0000, 0x4},
            {cfg, 0x14040408, 0xF}};
  if (variant == "window")
    return {{cfg, 0x1404040A, 0xF}, {cfg, 0x14040408, 0xF}, {cfg, 0x14040406, 0xF}, {cfg, 0x00000008, 0x1}};
  if (variant == "window_tight")
    return {{reg::HEALTH_MSE, 0x0020, 0xF}, {cfg, 0x1404040C, 0xF}, {cfg, 0x14040404, 0xF}, {cfg, 0x1404040C, 0xF},
            {cfg, 0x00000006, 0x1}, {cfg, 0x0000000A, 0x1}, {cfg, 0x00000004, 0x1}, {cfg, 0x14040408, 0xF},
            {reg::HEALTH_MSE, 0x0400, 0xF}};
  if (variant == "closed")
    return {{cfg, 0x00040408, 0xF}, {cfg, 0x14040408, 0xF}, {cfg, 0x00000000, 0x8}, {cfg, 0x14000000, 0x8},
            {cfg, 0x28040408, 0xF}, {cfg, 0xFF000000, 0x8}, {cfg, 0x00040408, 0xF}, {cfg, 0xFF040408, 0xF},
            {cfg, 0x14000000, 0x8}};
  if (variant == "energy")
    return {{reg::HEALTH_ENERGY, 0x00, 0xF}, {reg::HEALTH_ENERGY, 0x30, 0xF}, {reg::HEALTH_ENERGY, 0xFF, 0xF},
            {reg::HEALTH_ENERGY, 0x00, 0x1}, {reg::HEALTH_ENERGY, 0x60, 0x1}, {reg::HEALTH_ENERGY, 0x30, 0xF}};
  if (variant == "excursion")
    return {{reg::HEALTH_ENERGY, 0x0030, 0xF}, {reg::HEALTH_ENERGY, 0xC030, 0xF}, {reg::HEALTH_ENERGY, 0xFF30, 0xF},
            {reg::HEALTH_ENERGY, 0x0000, 0x2}, {reg::HEALTH_ENERGY, 0xC000, 0x2}, {reg::HEALTH_ENERGY, 0x0030, 0xF}};
  if (variant == "acq")
    return {{reg::ACQ_TIMEOUT, 0x0000, 0xF}, {reg::ACQ_TIMEOUT, 0x0001, 0xF}, {reg::ACQ_TIMEOUT, 0xFFFF, 0xF},
            {reg::ACQ_TIMEOUT, 0x0000, 0x3}, {reg::ACQ_TIMEOUT, 0x7530, 0xF}};
  if (variant == "quality")
    return {{reg::QUALITY_LIMIT, 0x0000, 0xF}, {reg::QUALITY_LIMIT, 0x0001, 0xF}, {reg::QUALITY_LIMIT, 0xFFFF, 0xF},
            {reg::QUALITY_LIMIT, 0x0000, 0x3}, {reg::QUALITY_LIMIT, 0x3000, 0xF}};
  return {};
}

template <class Dut>
void test_threshold_writes(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const std::vector<ThresholdWrite> writes = threshold_writes(args.variant);
  if (writes.empty()) {
    bench.fail("no writes for variant '%s'", args.variant.c_str());
    return;
  }
  if (!link_up(bench, 60000)) return;
  bench.write(reg::IRQ_STATUS, 0x7FFF);
  std::vector<int64_t> erased_before;
  for (int l = 0; l < cfg.lanes; ++l) erased_before.push_back(bench.erased_beats(l));

  std::vector<LaneStatus> last;
  for (int p = 0; p < cfg.phys(); ++p) last.push_back(bench.status(p));
  std::vector<int> down(cfg.phys(), 0);
  int64_t write_cycle = -1;
  std::string step = "none";
  ScopedMonitor<Dut> monitor(bench, [&] {
    for (int p = 0; p < cfg.phys(); ++p) {
      LaneStatus s = bench.status(p);
      if ((last[p].cdr_lock && !s.cdr_lock) || (last[p].marker_lock && !s.marker_lock) ||
          (last[p].aligned && !s.aligned) || (!last[p].failed && s.failed)) {
        if (!down[p]++)
          bench.fail("lane %d lost a lock or its alignment, or failed, on lm_status %lld beats after writing %s", p,
                     (long long)(bench.cycle() - write_cycle), step.c_str());
      }
      last[p] = s;
    }
  });

  const uint32_t alarms = reg::ST_FAILED | reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM | reg::ST_ACQ_TIMEOUT |
                          reg::ST_QUALITY_TIMEOUT;
  const uint32_t up = reg::ST_SD | reg::ST_CDR | reg::ST_MARKER | reg::ST_ALIGNED | reg::ST_GOOD;
  int reported = 0;
  auto poll = [&](const char* when) {
    for (int p = 0; p < cfg.phys(); ++p) {
      uint32_t status = bench.read(reg::lane(p, reg::LANE_STATUS));
      if (((status & alarms) || (status & up) != up) && reported++ < 8)
        bench.fail("LANE_STATUS 0x%05X of lane %d %s writing %s", status, p, when, step.c_str());
    }
  };

  const int rounds = args.events ? args.events : 4;
  int64_t written = 0;
  for (int round = 0; round < rounds; ++round) {
    for (const ThresholdWrite& w : writes) {
      bench.run(200 + int64_t(bench.rng()() % 1300));
      poll("before");
      char text[64];
      std::snprintf(text, sizeof text, "0x%08X with strobe 0x%X to 0x%03X", w.data, w.strobe, w.addr);
      step = text;
      write_cycle = bench.cycle();
      bench.write(w.addr, w.data, w.strobe);
      ++written;
      int64_t until = bench.cycle() + 64;
      while (bench.cycle() < until) poll("64 beats after");
    }
  }
  bench.run(200);
  poll("200 beats after");

  uint32_t irq = bench.read(reg::IRQ_STATUS);
  const uint32_t bad_irq = (1u << 6) | (1u << 8) | (1u << 10) | (1u << 12);
  if (irq & bad_irq) bench.fail("IRQ_STATUS 0x%04X: lane failed, alignment drop, lock loss or group down", irq);
  std::string erased;
  for (int l = 0; l < cfg.lanes; ++l) {
    int64_t delta = bench.erased_beats(l) - erased_before[l];
    erased += " " + std::to_string(l) + ":" + std::to_string(delta);
    if (delta) bench.fail("logical lane %d erased %lld beats under the writes", l, (long long)delta);
  }
  bench.note("%lld writes (%s) in %d rounds, erased beats per logical lane:%s, IRQ_STATUS 0x%04X", (long long)written,
             args.variant.c_str(), rounds, erased.c_str(), irq);
}

// Quarter-UI steps of a payload lane that is not the master, each aimed at
// an ADC word counted from the word that carries the first symbol of one of
// the lane's markers, and each taken back by the next shot. The lane rides
// them in quality hold. The hold must not end at a marker whose beat is
// written after the event but whose word came before the step, so the
// offsets run from just before the marker's word to past the data path of
// 41 beats. Each shot: marker lock kept on lm_status, the erased payload
// span at most MARKER_PERIOD + 384 beats, the lane good again 1,000 beats
// before the shot ends three marker periods after the step, the strict
// scoreboard throughout and no other lane erased.
template <class Dut>
void test_quarter_step_aimed(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  const int64_t period = cfg.marker_period;
  if (!link_up(bench, 60000)) return;
  uint32_t map = bench.read(reg::MAP_ACTIVE);
  const int logical = payload_logical(bench, map);
  const int lane = mapped_phys(map, logical);
  LaneFault& fault = bench.channel().fault(lane);
  fault.jump_beat = 0;
  fault.jump_ramp_beats = 0;
  std::vector<int64_t> erased_before;
  for (int l = 0; l < cfg.lanes; ++l) erased_before.push_back(bench.erased_beats(l));

  // Per cycle from the step: marker lock, and the erased beats of the lane
  bool active = false;
  int marker_falls = 0;
  int64_t first_beat = -1, last_beat = -1, erased = 0, erased_seen = bench.erased_beats(logical);
  LaneStatus last = bench.status(lane);
  ScopedMonitor<Dut> monitor(bench, [&] {
    LaneStatus s = bench.status(lane);
    if (active) {
      if (last.marker_lock && !s.marker_lock) ++marker_falls;
      if (bench.erased_beats(logical) != erased_seen) {
        ++erased;
        last_beat = bench.next_output_beat() - 1;
        if (first_beat < 0) first_beat = last_beat;
      }
    }
    erased_seen = bench.erased_beats(logical);
    last = s;
  });

  const int offsets[] = {-2, 0, 2, 8, 20, 44, -1, 1, 4, 30, 40, 64};
  double ui = 0.25;
  int shots = 0, failed_shots = 0;
  for (int offset : offsets) {
    const int errors_before = bench.errors();
    int64_t marker = bench.partner().marker_at_or_before(bench.cycle()) + period;
    int index = 0;
    int64_t word = adc_word_of_symbol(bench, lane, marker * cfg.p, &index) + offset;
    while (word < bench.cycle() + 1500) {
      marker += period;
      word = adc_word_of_symbol(bench, lane, marker * cfg.p, &index) + offset;
    }
    while (bench.cycle() < word) bench.step();
    first_beat = last_beat = -1;
    erased = 0;
    marker_falls = 0;
    active = true;
    fault.jump_ui += ui;
    bench.run(3 * period - 1000);
    uint32_t status = bench.read(reg::lane(lane, reg::LANE_STATUS));
    bench.run(1000);
    active = false;

    int64_t span = 0;
    if (first_beat >= 0)
      for (int64_t b = first_beat; b <= last_beat; ++b) span += bench.partner().is_marker(b) ? 0 : 1;
    bench.note("step %+.2f UI at word %lld, %+d from the word of marker beat %lld (first symbol at %d): %lld beats "
               "erased over a payload span of %lld (beats %lld to %lld), %d marker lock falls, LANE_STATUS 0x%05X "
               "1,000 beats before the end of the shot",
               ui, (long long)word, offset, (long long)marker, index, (long long)erased, (long long)span,
               (long long)first_beat, (long long)last_beat, marker_falls, status);
    const int64_t span_limit = period + 384;
    if (marker_falls)
      bench.fail("step %+.2f UI at %+d: lane %d lost its marker lock %d times", ui, offset, lane, marker_falls);
    if (span > span_limit)
      bench.fail("step %+.2f UI at %+d: logical lane %d erased over %lld payload beats, beyond MARKER_PERIOD + 384 = "
                 "%lld",
                 ui, offset, logical, (long long)span, (long long)span_limit);
    const uint32_t up = reg::ST_CDR | reg::ST_MARKER | reg::ST_ALIGNED | reg::ST_GOOD;
    if ((status & up) != up || (status & (reg::ST_FAILED | reg::ST_PHASE_ALARM | reg::ST_QUALITY_ALARM)))
      bench.fail("step %+.2f UI at %+d: LANE_STATUS 0x%05X of lane %d 1,000 beats before the end of the shot", ui,
                 offset, status, lane);
    if (bench.clean_streak(logical) < 900)
      bench.fail("step %+.2f UI at %+d: logical lane %d not clean at the end of the shot", ui, offset, logical);
    ++shots;
    if (bench.errors() != errors_before) ++failed_shots;
    ui = -ui;
  }
  for (int l = 0; l < cfg.lanes; ++l) {
    if (l == logical) continue;
    int64_t delta = bench.erased_beats(l) - erased_before[l];
    if (delta) bench.fail("logical lane %d erased %lld beats by another lane's steps", l, (long long)delta);
  }
  bench.note("%d shots on lane %d (logical %d), %d with a failed check", shots, lane, logical, failed_shots);
}

// adc_valid low for 1, 2, 3 and 7 cycles on a payload lane, the master and
// the spare, with repair off. The lane manager drives lm_status from its
// register of the lane's own register of adc_valid, so a fall of adc_valid in
// cycle c must show as signal detect low on lm_status from cycle c + 2, a
// rise likewise two cycles on, and the marker lock that the fall takes down
// must be low from cycle c + 3. Each lane is let recover before the next shot.
template <class Dut>
void test_signal_detect(Bench<Dut>& bench, const TestArgs&) {
  const BuildConfig& cfg = bench.cfg();
  const int64_t period = cfg.marker_period;
  const int delay = 2;
  if (!link_up(bench, 60000)) return;
  struct Shot {
    const char* role;
    int cycles;
  };
  const Shot shots[] = {{"payload", 1}, {"master", 2}, {"spare", 3}, {"payload", 7}, {"master", 1}, {"spare", 1}};
  for (const Shot& shot : shots) {
    if (!wait_lanes_up(bench, 4 * period)) {
      bench.fail("lanes not all up before adc_valid low for %d cycles on the %s", shot.cycles, shot.role);
      return;
    }
    uint32_t map = bench.read(reg::MAP_ACTIVE);
    int lane = std::string(shot.role) == "spare"    ? unmapped_lane(bench, map)
               : std::string(shot.role) == "master" ? master_lane(bench.read(reg::MASTER_STATUS))
                                                    : mapped_phys(map, payload_logical(bench, map));
    if (lane < 0) {
      bench.fail("no lane in the role of %s", shot.role);
      return;
    }
    bench.run(int64_t(bench.rng()() % 64));

    // Signal detect on lm_status from four cycles before the fall
    const int64_t fall = bench.cycle() + 4;
    const int64_t rise = fall + shot.cycles;
    std::string seen, want, locks, locks_want;
    int wrong = 0, wrong_locks = 0;
    for (int64_t c = fall - 4; c < rise + delay + 4; ++c) {
      // lm_status comes from flops, so before the edge it shows cycle c
      LaneStatus s = bench.status(lane);
      bench.force_signal_detect(lane, c >= fall && c < rise ? 0 : -1);
      bench.step();
      bool expected = !(c >= fall + delay && c < rise + delay);
      bool locked = c < fall + delay + 1;
      seen += s.signal_detect ? '1' : '0';
      want += expected ? '1' : '0';
      locks += s.marker_lock ? '1' : '0';
      locks_want += locked ? '1' : '0';
      wrong += s.signal_detect != expected;
      wrong_locks += s.marker_lock != locked;
    }
    bench.force_signal_detect(lane, -1);
    bench.note("adc_valid low for %d cycles from cycle %lld on lane %d (%s), lm_status from cycle %lld: signal "
               "detect %s (expected %s), marker lock %s (expected %s)",
               shot.cycles, (long long)fall, lane, shot.role, (long long)(fall - 4), seen.c_str(), want.c_str(),
               locks.c_str(), locks_want.c_str());
    if (wrong)
      bench.fail("lane %d: lm_status signal detect wrong in %d cycles around adc_valid low for %d cycles", lane, wrong,
                 shot.cycles);
    if (wrong_locks)
      bench.fail("lane %d: lm_status marker lock wrong in %d cycles around adc_valid low for %d cycles", lane,
                 wrong_locks, shot.cycles);
  }
  if (!wait_lanes_up(bench, 4 * period)) bench.fail("lanes not all up after the last shot");
}

}  // namespace ajr
