// Repairs timed against the bring-up and the group's marker reads
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"

namespace ajr {

// Fresh start of the partner, channel and block between the points of one run:
// every logical lane back on its own physical lane and the spare idle
template <class Dut>
void restart_link(Bench<Dut>& bench) {
  const BuildConfig& cfg = bench.cfg();
  for (int p = 0; p < cfg.phys(); ++p) {
    bench.channel().fault(p) = LaneFault{};
    bench.partner().send(p, p < cfg.lanes ? p : -1, bench.cycle());
  }
  bench.allow_group_down(true);
  reset_with_access(bench);
  bench.allow_group_down(false);
}

// Beats of logical lane 0 from a lane event to its repair, on the one-lane build
struct RepairTimes {
  int64_t failed = -1;      // lm_status failed rises
  int64_t requested = -1;   // lm_req_valid rises
  int64_t restored = -1;    // every lane clean for 200 beats
};

// Physical lane 0 of the one-lane build loses its signal for good a drawn
// number of beats (50 to 250) after logical lane 0 first leaves good data,
// with REPAIR_EN set and the spare locked and idle. The specification fails
// a lane whose data has been passed as good as it fails an up lane, in the
// cycle after signal detect is seen low, so the lane must read failed on
// lm_status within 16 beats of the loss, without ACQ_TIMEOUT, and the request
// must follow within 32 beats. The repair time is that of the randomized
// events: from the later of the loss and the spare's CDR lock to the cycle in
// which every lane has been clean for 200 beats, against the 10,000 of the
// requirements. Each point is a fresh reset and bring-up, and the points are
// spread evenly over the range.
//
// Variant acq_off writes ACQ_TIMEOUT as zero before the bring-up. Variant cdr
// cuts the lane to noise with adc_valid kept high, so its CDR lock falls
// instead, and the lane must read failed within 16 beats of lm_status
// showing the lock down. Variant cdr_acq_off does both.
template <class Dut>
void test_early_loss(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const bool cdr = args.variant == "cdr" || args.variant == "cdr_acq_off";
  const bool acq_off = args.variant == "acq_off" || args.variant == "cdr_acq_off";
  const int spare = cfg.lanes;
  const int points = args.events ? args.events : 4;
  LinkManager& lm = bench.link_manager();
  lm.set_policy(LinkManager::Policy::accept, 40);
  std::mt19937_64 draw(args.seed * 0x9E3779B97F4A7C15ull + 5);
  int passed = 0;

  for (int point = 0; point < points; ++point) {
    int errors_before = bench.errors();
    restart_link(bench);
    if (acq_off) bench.write(reg::ACQ_TIMEOUT, 0);
    bench.bring_up();
    bench.write(reg::CTRL, 0x7);
    bench.write(reg::IRQ_STATUS, 0x7FFF);

    // Beat B: the first valid beat with logical lane 0 not erased
    bool good = bench.wait_until([&] { return bench.dut().m_axis_tvalid && !get_bits(bench.dut().m_axis_tuser, 0, 1); },
                                 60000);
    if (!good) {
      bench.fail("point %d: logical lane 0 never left good data", point);
      return;
    }
    const int64_t first_good = bench.cycle();
    const int span = 200 / points;
    const int offset = 50 + point * span + int(draw() % uint64_t(span + 1));
    const int64_t loss = first_good + offset;
    LaneFault& fault = bench.channel().fault(0);
    fault.loss_from = loss;
    fault.detect_delay = cdr ? 1000000000 : 0;
    const size_t requests_before = bench.request_cycles().size();

    // Failure, lock fall and request, beat by beat
    RepairTimes times;
    int64_t lock_fall = -1;
    ScopedMonitor<Dut> monitor(bench, [&] {
      if (bench.cycle() < loss) return;
      LaneStatus s = bench.status(0);
      if (!s.cdr_lock && lock_fall < 0) lock_fall = bench.cycle();
      if (s.failed && times.failed < 0) times.failed = bench.cycle();
    });
    bool restored = bench.wait_until([&] { return bench.cycle() >= loss + 200 && bench.clean_streak(0) >= 200; },
                                     12000 + 200);
    if (bench.request_cycles().size() > requests_before) times.requested = bench.request_cycles()[requests_before];
    if (restored) times.restored = bench.cycle();

    const int64_t from = std::max(loss, bench.lock_rise(spare));
    const int64_t reference = cdr ? lock_fall : loss;
    bench.note("point %d: loss at B + %d (B = cycle %lld), lock down %+lld, failed %+lld, request %+lld, restored "
               "%+lld beats from the loss",
               point, offset, (long long)first_good, (long long)(lock_fall < 0 ? -1 : lock_fall - loss),
               (long long)(times.failed < 0 ? -1 : times.failed - loss),
               (long long)(times.requested < 0 ? -1 : times.requested - loss),
               (long long)(times.restored < 0 ? -1 : times.restored - loss));
    if (cdr && lock_fall < 0) bench.fail("point %d: CDR lock of lane 0 never fell on noise", point);
    if (times.failed < 0)
      bench.fail("point %d: lane 0 not failed within %lld beats of the loss", point, (long long)(bench.cycle() - loss));
    else if (reference >= 0 && times.failed > reference + 16)
      bench.fail("point %d: lane 0 failed %lld beats after %s, expected within 16", point,
                 (long long)(times.failed - reference), cdr ? "its CDR lock fell" : "the loss");
    if (times.requested < 0)
      bench.fail("point %d: no remap request after the loss", point);
    else if (times.failed >= 0 && times.requested > times.failed + 32)
      bench.fail("point %d: request %lld beats after the failure, expected within 32", point,
                 (long long)(times.requested - times.failed));
    if (!restored)
      bench.fail("point %d: logical lane 0 not restored within %lld beats of the loss", point,
                 (long long)(bench.cycle() - loss));
    else if (times.restored - from > 10000)
      bench.fail("point %d: repair took %lld beats, target 10,000", point, (long long)(times.restored - from));
    if (times.failed >= 0) {
      uint32_t status = bench.read(reg::lane(0, reg::LANE_STATUS));
      if (status & reg::ST_ACQ_TIMEOUT)
        bench.fail("point %d: lane 0 failed by the acquisition timeout (LANE_STATUS 0x%05X)", point, status);
    }
    if (restored && mapped_phys(bench.read(reg::MAP_ACTIVE), 0) != spare)
      bench.fail("point %d: logical lane 0 restored but not mapped onto the spare", point);
    // A lane left unrepaired takes the group down, which is no further finding
    bench.allow_group_down(bench.errors() != errors_before);
    bench.run(500);
    if (restored && bench.clean_streak(0) < 500) bench.fail("point %d: logical lane 0 not clean after the repair", point);
    bench.allow_group_down(false);
    if (bench.errors() == errors_before) ++passed;
  }
  std::printf("early loss%s%s: %d of %d points repaired in time\n", args.variant.empty() ? "" : ", variant ",
              args.variant.c_str(), passed, points);
}

// Physical lane 0 of the one-lane build, the only mapped lane, loses
// adc_valid before the next marker reaches it, and the link manager accepts
// after a fixed delay drawn in 230 to 250 beats. The loss is placed so that
// the accept is taken a chosen number of beats after that marker reaches lane
// 0 (the offsets in the list below, one fresh bring-up each). Lane 0 leaves
// the group's alignment at the marker read of that marker, the spare restarts
// its hunt with ID 0 at the accept, and for an accept taken after the
// marker's partner beat it confirms on the next two markers, so it is due at
// the read two marker periods after the one that dropped lane 0. The group
// must stay up there (no IRQ_GROUP_DOWN, and the scoreboard's check of two
// low TVALID beats in a row), and logical lane 0 must be restored on the
// spare within 10,000 beats of the loss, measured as in test_early_loss.
//
// Variant aimed takes offsets 0 to 30 beats, the filed case. Variant
// neighbours takes accepts before the marker and well after it, where the
// spare joins one read earlier or the timing of the take-down is missed.
template <class Dut>
void test_join_at_takedown(Bench<Dut>& bench, const TestArgs& args) {
  const BuildConfig& cfg = bench.cfg();
  const int spare = cfg.lanes;
  std::vector<int> offsets;
  if (args.variant == "neighbours")
    offsets = {-60, -30, -10, 40, 60};
  else
    offsets = {0, 8, 15, 23, 30};
  std::mt19937_64 draw(args.seed * 0x9E3779B97F4A7C15ull + 17);
  LinkManager& lm = bench.link_manager();
  // Loss to the request, as measured on the one-lane build for an up lane
  int latency = 3;
  int passed = 0;

  for (size_t point = 0; point < offsets.size(); ++point) {
    int errors_before = bench.errors();
    restart_link(bench);
    bench.bring_up();
    if (!bench.wait_all_clean(1000, 60000)) {
      bench.fail("point %zu: link not up", point);
      return;
    }
    const int delay = 230 + int(draw() % 21);
    lm.set_policy(LinkManager::Policy::accept, delay);
    bench.write(reg::CTRL, 0x7);
    bench.write(reg::IRQ_STATUS, 0x7FFF);
    bench.run(10);

    int64_t marker = next_marker_word(bench, 0);
    if (marker - bench.cycle() < delay + 200) marker += cfg.marker_period;
    const int offset = offsets[point];
    const int64_t loss = marker + offset - delay - latency;
    LaneFault& fault = bench.channel().fault(0);
    fault.loss_from = loss;
    fault.detect_delay = 0;
    const size_t requests_before = bench.request_cycles().size();

    bool group_down = false;
    ScopedMonitor<Dut> monitor(bench, [&] {
      if (bench.cycle() > loss && !bench.group_seen()) group_down = true;
    });
    bool restored = bench.wait_until([&] { return bench.cycle() >= loss + 200 && bench.clean_streak(0) >= 200; },
                                     loss + 14000 - bench.cycle());
    int64_t accept = -1;
    if (bench.request_cycles().size() > requests_before) {
      int64_t request = bench.request_cycles()[requests_before];
      accept = request + delay;
      latency = int(request - loss);
    }
    const int64_t from = std::max(loss, bench.lock_rise(spare));
    uint32_t irq = bench.read(reg::IRQ_STATUS);
    bench.note("point %zu: loss %lld beats before the marker, link manager delay %d, accept %+lld beats from the "
               "marker, %s, group %s, restored %lld beats after the accept and %lld after the loss",
               point, (long long)(marker - loss), delay, (long long)(accept < 0 ? -99999 : accept - marker),
               (irq & (1u << 12)) ? "IRQ_GROUP_DOWN" : "no IRQ_GROUP_DOWN", group_down ? "went down" : "stayed up",
               (long long)(restored && accept >= 0 ? bench.cycle() - accept : -1),
               (long long)(restored ? bench.cycle() - from : -1));
    if (accept < 0) bench.fail("point %zu: no remap request after the loss", point);
    if (irq & (1u << 12)) bench.fail("point %zu: group taken down (IRQ_GROUP_DOWN)", point);
    if (!restored)
      bench.fail("point %zu: logical lane 0 not restored within 14,000 beats of the loss", point);
    else if (bench.cycle() - from > 10000)
      bench.fail("point %zu: repair took %lld beats, target 10,000", point, (long long)(bench.cycle() - from));
    bench.run(300);
    if (bench.errors() == errors_before) ++passed;
  }
  std::printf("join at take-down%s%s: %d of %zu points kept the group and repaired in time\n",
              args.variant.empty() ? "" : ", variant ", args.variant.c_str(), passed, offsets.size());
}

}  // namespace ajr
