// Stalled TCK under EXTEST (spec: Stall guard, Latency budget): a trip with
// tck stopped high and low in every TAP state where EXTEST is active, no trip
// for tck periods up to threshold - 4, and an override that holds until
// Test-Logic-Reset.
#include <cstdio>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;
using vox::TapState;

const TapState kExtestStates[] = {
    vox::kRunIdle,  vox::kSelectDr,  vox::kCaptureDr, vox::kShiftDr, vox::kExit1Dr,
    vox::kPauseDr,  vox::kExit2Dr,   vox::kUpdateDr,  vox::kSelectIr, vox::kCaptureIr,
    vox::kShiftIr,  vox::kExit1Ir,   vox::kPauseIr,   vox::kExit2Ir, vox::kUpdateIr,
};

// Sub-cycle offsets of the tck edges from the clk_sys rising edge, in ps,
// and the tck periods (clk_sys cycles) the sweep pairs with them: from the
// 4:1 limit of the specification to a slow tck.
const uint64_t kPhasesPs[] = {300, 900, 1700, 2300};
const double kSweepPeriods[] = {4, 5.5, 8, 13};

constexpr int kSmallThreshold = 64;
constexpr int kMidThreshold = 1000;
// Margin on top of threshold + 4 before a missing trip is a failure; the
// latency figure decides the pass, this only bounds the wait.
constexpr uint64_t kTripWaitSlack = 64;
constexpr uint64_t kReleaseWaitCycles = 32;
constexpr int kNoTripBits = 10;

struct Stats {
  int cases = 0;
  int trips = 0;
  int no_trip_runs = 0;
};

std::vector<uint8_t> random_bits(Harness& h, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = h.rand_below(2);
  return bits;
}

// Phase of the next tck edge: the clk_sys rise after a short gap plus offset.
void set_phase(Harness& h, uint64_t offset_ps) {
  h.resume_tck_at(h.next_clk_rise() + 4 * h.clk_period() + offset_ps);
}

// Loads EXTEST and leaves tck stopped in target, with the last edge a rising
// edge (stop high) or a falling edge in target (stop low).
void stop_in(Harness& h, TapState target, bool stop_high) {
  h.set_stop_high(stop_high);
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  if (target == vox::kUpdateIr) {
    // The shift stage must hold EXTEST again, or the latch reloads another
    // opcode on the Update-IR falling edge.
    h.ir_scan(h.params().extest_op, vox::kUpdateIr);
  } else if (target == vox::kRunIdle) {
    h.queue_bit(false, false);
  } else {
    h.goto_state(target);
  }
  h.tap_run();
}

// Waits for the trip, checks pins, tdo_oe and records, then releases through
// Test-Logic-Reset.
void expect_trip_and_release(Harness& h, Stats* stats, const char* what) {
  const uint32_t threshold = h.cfg_model().active.threshold;
  const int trips_before = h.stall_trips();
  h.take_delivered();
  if (!h.pins_owned()) h.fail("%s: EXTEST does not own the pins before the stop", what);
  if (h.guard_tripped()) h.fail("%s: guard tripped while tck was running", what);
  const bool tripped = h.run_until([&h] { return h.guard_tripped(); }, threshold + kTripWaitSlack);
  ++stats->cases;
  if (!tripped || h.stall_trips() != trips_before + 1) {
    h.fail("%s: no stall trip within threshold %u + %llu cycles", what, threshold,
           static_cast<unsigned long long>(kTripWaitSlack));
  } else {
    ++stats->trips;
    if (h.last_trip_latency() > 4)
      h.fail("%s: trip %.2f cycles after the last tck edge beyond threshold %u", what,
             h.last_trip_latency(), threshold);
    if (h.pad_o() != h.expected_safe_o() || h.pad_oe() != h.expected_safe_oe())
      h.fail("%s: pads %04x/%04x not in the safe set %04x/%04x", what, h.pad_o(), h.pad_oe(),
             h.expected_safe_o(), h.expected_safe_oe());
    if (h.tdo_oe()) h.fail("%s: tdo_oe high after the trip", what);
  }
  h.run_cycles(8);
  if (!h.guard_tripped()) h.fail("%s: trip not held with tck stopped", what);
  h.tms_reset(5);
  h.tap_run();
  if (!h.run_until([&h] { return !h.guard_tripped(); }, kReleaseWaitCycles))
    h.fail("%s: no release after Test-Logic-Reset", what);
  h.drain();
  int trip_records = 0, release_records = 0;
  for (uint32_t record : h.take_delivered()) {
    if (vox::record_type(record) == vox::kRecTrip) {
      ++trip_records;
      if (vox::record_value(record) != vox::kTripCauseStall)
        h.fail("%s: TRIP record %08x does not give cause stall", what, record);
    }
    if (vox::record_type(record) == vox::kRecRelease) ++release_records;
  }
  if (trip_records != 1 || release_records != 1)
    h.fail("%s: %d TRIP and %d RELEASE records, expected one each", what, trip_records,
           release_records);
}

void sweep(Harness& h, Stats* stats, uint64_t phase_ps, double tck_cycles) {
  for (TapState state : kExtestStates) {
    for (int high = 0; high < 2; ++high) {
      char what[96];
      snprintf(what, sizeof what, "threshold %u, %s, stopped %s, phase %llups",
               h.cfg_model().active.threshold, vox::tap_state_name(state), high ? "high" : "low",
               static_cast<unsigned long long>(phase_ps));
      h.set_tck_cycles(tck_cycles);
      set_phase(h, phase_ps);
      stop_in(h, state, high != 0);
      if (h.tck_model().state != state) h.fail("%s: TAP stopped in the wrong state", what);
      expect_trip_and_release(h, stats, what);
    }
  }
}

// tck at period_cycles (plus jitter) under EXTEST: no trip while it runs.
void no_trip_run(Harness& h, Stats* stats, double period_cycles, double jitter_cycles,
                 uint64_t phase_ps) {
  char what[96];
  snprintf(what, sizeof what, "threshold %u, tck period %.1f (+-%.1f) cycles",
           h.cfg_model().active.threshold, period_cycles, jitter_cycles / 2);
  h.set_tck_cycles(period_cycles, jitter_cycles);
  set_phase(h, phase_ps);
  h.set_stop_high(h.chance(0.5));
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  const int trips_before = h.guard_trip_edges();
  for (int bit = 0; bit < kNoTripBits; ++bit) h.queue_bit(false, h.rand_below(2));
  h.tap_run();
  ++stats->no_trip_runs;
  if (h.guard_trip_edges() != trips_before) h.fail("%s: tripped while tck was running", what);
  // The stop after the run must trip: the guard was armed all along.
  expect_trip_and_release(h, stats, what);
  h.set_tck_cycles(8);
}

// After a trip, tck resumes and a new instruction is loaded: the override
// holds until Test-Logic-Reset.
void override_hold(Harness& h, Stats* stats) {
  h.set_tck_cycles(8);
  stop_in(h, vox::kPauseDr, true);
  if (!h.run_until([&h] { return h.guard_tripped(); }, h.cfg_model().active.threshold + kTripWaitSlack))
    h.fail("override hold: no trip");
  ++stats->cases;
  uint64_t tdo_oe_cycles = 0;
  bool released_early = false;
  h.set_edge_hook([&] {
    if (h.tdo_oe()) ++tdo_oe_cycles;
    if (!h.guard_tripped()) released_early = true;
    if (h.pad_o() != h.expected_safe_o() || h.pad_oe() != h.expected_safe_oe())
      h.fail("override hold: pads left the safe set");
  });
  h.ir_scan(h.params().sample_op, vox::kRunIdle);
  h.dr_scan(random_bits(h, 3 * h.params().n_bidir + h.params().n_in), vox::kRunIdle);
  h.ir_scan(h.params().bypass_op(), vox::kRunIdle);
  h.dr_scan(random_bits(h, 8), vox::kRunIdle);
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.dr_scan(random_bits(h, 3 * h.params().n_bidir + h.params().n_in), vox::kRunIdle);
  h.tap_run();
  h.run_cycles(200);
  h.set_edge_hook(nullptr);
  if (released_early) h.fail("override hold: released without Test-Logic-Reset");
  if (tdo_oe_cycles) h.fail("override hold: tdo_oe high for %llu cycles", static_cast<unsigned long long>(tdo_oe_cycles));
  if (h.tck_model().ir_value != h.params().extest_op) h.fail("override hold: IR not reloaded");
  const int releases_before = h.releases_seen();
  h.tms_reset(5);
  h.tap_run();
  if (!h.run_until([&h] { return !h.guard_tripped(); }, kReleaseWaitCycles))
    h.fail("override hold: no release after Test-Logic-Reset");
  h.drain();
  if (h.releases_seen() != releases_before + 1) h.fail("override hold: no RELEASE record");
}

}  // namespace

int main(int argc, char** argv) {
  Harness h(argc, argv);
  h.start();
  Stats stats;

  std::vector<uint8_t> safe_o(h.params().n_bidir), safe_oe(h.params().n_bidir);
  do {
    for (auto& bit : safe_o) bit = h.rand_below(2);
    for (auto& bit : safe_oe) bit = h.rand_below(2);
  } while (h.mask_of(safe_o) == 0 || h.mask_of(safe_oe) == 0);
  if (!h.commit_safe_set(safe_o, safe_oe)) h.fail("safe set commit refused");
  h.note("safe set o=%04x oe=%04x", h.mask_of(safe_o), h.mask_of(safe_oe));

  // Default threshold: once stopped high, once stopped low, in random states.
  const int states = sizeof kExtestStates / sizeof kExtestStates[0];
  for (int high = 1; high >= 0; --high) {
    const TapState state = kExtestStates[h.rand_below(states)];
    char what[96];
    snprintf(what, sizeof what, "default threshold, %s, stopped %s", vox::tap_state_name(state),
             high ? "high" : "low");
    h.note("%s", what);
    h.set_tck_cycles(8);
    set_phase(h, kPhasesPs[h.rand_below(4)]);
    stop_in(h, state, high != 0);
    expect_trip_and_release(h, &stats, what);
  }

  // The largest threshold, where the counter saturates.
  constexpr uint32_t kMaxThreshold = (1u << 20) - 1;
  if (!h.commit_threshold(kMaxThreshold)) h.fail("threshold %u refused", kMaxThreshold);
  {
    const TapState state = kExtestStates[h.rand_below(states)];
    const bool high = h.chance(0.5);
    char what[96];
    snprintf(what, sizeof what, "threshold 2^20 - 1, %s, stopped %s", vox::tap_state_name(state),
             high ? "high" : "low");
    h.set_tck_cycles(8);
    set_phase(h, kPhasesPs[h.rand_below(4)]);
    stop_in(h, state, high);
    expect_trip_and_release(h, &stats, what);
  }

  // Full sweep at small thresholds, over several phases and tck rates.
  if (!h.commit_threshold(kSmallThreshold)) h.fail("threshold %d refused", kSmallThreshold);
  for (int idx = 0; idx < 4; ++idx) sweep(h, &stats, kPhasesPs[idx], kSweepPeriods[idx]);
  if (!h.commit_threshold(kMidThreshold)) h.fail("threshold %d refused", kMidThreshold);
  sweep(h, &stats, kPhasesPs[h.rand_below(4)], 8);

  // No trip for periods of threshold - 4 and below, at several thresholds.
  const uint32_t thresholds[] = {64, 333, 2000};
  for (uint32_t threshold : thresholds) {
    if (!h.commit_threshold(threshold)) h.fail("threshold %u refused", threshold);
    no_trip_run(h, &stats, threshold - 4.0, 0, kPhasesPs[h.rand_below(4)]);
    no_trip_run(h, &stats, threshold - 4.0, 0, kPhasesPs[h.rand_below(4)]);
    no_trip_run(h, &stats, threshold - 8.0, 4.0, kPhasesPs[h.rand_below(4)]);
    no_trip_run(h, &stats, 4 + h.rand_below(threshold - 8), 0, kPhasesPs[h.rand_below(4)]);
  }

  if (!h.commit_threshold(kSmallThreshold)) h.fail("threshold %d refused", kSmallThreshold);
  override_hold(h, &stats);

  // From the last tck edge of either kind, as the requirement states it (a
  // stop low after a slow tck gives a negative minimum), and from the last
  // rising edge, the spec's t0.
  printf("FIGURE trip_latency_cycles min=%.2f max=%.2f target=threshold+4\n",
         h.trip_latency_min(), h.trip_latency_max());
  printf("FIGURE trip_latency_from_rise_cycles min=%.2f max=%.2f target=threshold+4\n",
         h.trip_latency_rise_min(), h.trip_latency_rise_max());
  if (h.stall_trips() == 0 || h.trip_latency_max() > 4)
    h.fail("trip latency max %.2f cycles beyond the threshold (target 4)", h.trip_latency_max());
  h.note("%d stall cases, %d stall trips measured, %d no-trip runs", stats.cases,
         h.stall_trips(), stats.no_trip_runs);
  h.finish("test_stall");
}
