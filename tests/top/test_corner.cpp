// Corner cases (spec: Stall guard, Resets, Latency budget): trst_n during
// Update-DR in both tck phases, rst_sys during EXTEST with tck running and
// stopped, tck periods of threshold + 4 and threshold - 4 cycles, tck resuming
// after a trip without a reset, and releases by trst_n and a short dwell.
#include <cstdio>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;

constexpr int kResetHoldCycles = 6;
constexpr int kTrstHoldCycles = 8;
constexpr uint64_t kTripSlack = 64;
constexpr uint64_t kReleaseWait = 32;
constexpr uint64_t kHoldCycles = 1000;

std::vector<uint8_t> random_bits(Harness& h, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = h.rand_below(2);
  return bits;
}

int cells_of(const Harness& h) { return 3 * h.params().n_bidir + h.params().n_in; }

void expect_update_pins(Harness& h, const std::vector<uint8_t>& pattern, const char* what) {
  uint32_t exp_o = 0, exp_oe = 0;
  for (int pin = 0; pin < h.params().n_bidir; ++pin) {
    if (pattern[3 * pin]) exp_o |= 1u << pin;
    if (pattern[3 * pin + 1]) exp_oe |= 1u << pin;
  }
  if (h.pad_o() != exp_o || h.pad_oe() != exp_oe)
    h.fail("%s: pads %04x/%04x, update latches should give %04x/%04x", what, h.pad_o(),
           h.pad_oe(), exp_o, exp_oe);
}

bool pads_safe(Harness& h) {
  return h.pad_o() == h.expected_safe_o() && h.pad_oe() == h.expected_safe_oe() && !h.tdo_oe();
}

// Counts records of a type and value delivered since the last take.
int count_records(Harness& h, uint32_t type, uint32_t value) {
  int count = 0;
  for (uint32_t record : h.take_delivered())
    if (vox::record_type(record) == type && vox::record_value(record) == value) ++count;
  return count;
}

void release(Harness& h, const char* what) {
  h.tms_reset(5);
  h.tap_run();
  if (!h.run_until([&h] { return !h.guard_tripped(); }, kReleaseWait))
    h.fail("%s: no release after Test-Logic-Reset", what);
  h.drain();
  if (count_records(h, vox::kRecRelease, 0) != 1) h.fail("%s: no RELEASE record", what);
}

void random_safe_set(Harness& h) {
  std::vector<uint8_t> safe_o(h.params().n_bidir), safe_oe(h.params().n_bidir);
  do {
    for (auto& bit : safe_o) bit = h.rand_below(2);
    for (auto& bit : safe_oe) bit = h.rand_below(2);
  } while (h.mask_of(safe_oe) == 0);
  if (!h.commit_safe_set(safe_o, safe_oe)) h.fail("safe set commit refused");
}

// ---- trst_n asserted in Update-DR, tck stopped high (before the update
// latches load) or low (after).
void trst_in_update_dr(Harness& h, bool stop_high) {
  const char* what = stop_high ? "trst_n in Update-DR, tck high" : "trst_n in Update-DR, tck low";
  h.set_stop_high(stop_high);
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  const std::vector<uint8_t> pattern = random_bits(h, cells_of(h));
  h.dr_scan(pattern, vox::kUpdateDr);
  h.tap_run();
  if (h.tck_model().state != vox::kUpdateDr) h.fail("%s: not stopped in Update-DR", what);
  if (!stop_high) expect_update_pins(h, pattern, what);
  h.take_delivered();
  h.set_trst(true);
  if (h.pad_o() != h.core_o() || h.pad_oe() != h.core_oe()) h.fail("%s: pads not the core's", what);
  if (h.dut_tap_state() != vox::kTestLogicReset) h.fail("%s: TAP not in Test-Logic-Reset", what);
  if (h.dut_ir_value() != h.params().idcode_op) h.fail("%s: IR latch not IDCODE", what);
  if (h.tdo_oe()) h.fail("%s: tdo_oe high", what);
  h.run_cycles(kTrstHoldCycles);
  h.set_trst(false);
  h.run_cycles(kTrstHoldCycles);
  if (h.guard_tripped()) h.fail("%s: guard tripped", what);
  // EXTEST without Update-DR: the cleared latches disable every pin.
  h.set_stop_high(false);
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.tap_run();
  if (h.pad_o() != 0 || h.pad_oe() != 0)
    h.fail("%s: latches not cleared, pads %04x/%04x", what, h.pad_o(), h.pad_oe());
  h.tms_reset(5);
  h.tap_run();
  h.drain();
  if (count_records(h, vox::kRecTapReset, vox::kResetCauseTrst) != 1)
    h.fail("%s: no TAP_RESET record with cause trst_n", what);
}

// ---- rst_sys while EXTEST owns the pins: safe from the first reset edge to
// Test-Logic-Reset, TRIP with cause system reset at the release.
void reset_in_extest(Harness& h, bool tck_running, bool already_tripped, int* violations) {
  char what[96];
  snprintf(what, sizeof what, "rst_sys in EXTEST, tck %s%s", tck_running ? "running" : "stopped",
           already_tripped ? ", guard already tripped" : "");
  random_safe_set(h);
  h.set_stop_high(h.chance(0.5));
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.dr_scan(random_bits(h, cells_of(h)), vox::kPauseDr);
  h.tap_run();
  if (already_tripped) {
    if (!h.run_until([&h] { return h.guard_tripped(); }, h.cfg_model().active.threshold + kTripSlack))
      h.fail("%s: no stall trip first", what);
    h.drain();
  }
  if (tck_running) {
    // Stay in Pause-DR with tck running through the reset.
    for (int bit = 0; bit < 200; ++bit) h.queue_bit(false, h.rand_below(2));
  }
  h.run_cycles(20);
  h.take_delivered();
  h.set_rst_sys(true);
  h.run_cycles(1);  // rst_sys is driven after this edge
  bool window = false;
  int bad = 0;
  h.set_edge_hook([&] {
    if (window && !pads_safe(h)) {
      if (bad++ < 3)
        h.fail("%s: pads %04x/%04x tdo_oe %d, safe set %04x/%04x", what, h.pad_o(), h.pad_oe(),
               h.tdo_oe(), h.expected_safe_o(), h.expected_safe_oe());
    }
  });
  h.run_cycles(1);  // the first edge that samples rst_sys
  window = true;
  if (!pads_safe(h)) {
    if (bad++ < 3) h.fail("%s: pads not safe after the first reset edge", what);
  }
  h.run_cycles(kResetHoldCycles - 1);
  h.set_rst_sys(false);
  if (!h.run_until([&h] { return h.guard_tripped(); }, 16))
    h.fail("%s: no TRIP after the rst_sys release", what);
  if (tck_running) {
    h.tap_run();
    // tck keeps running in Pause-DR: still tripped.
    for (int bit = 0; bit < 50; ++bit) h.queue_bit(false, 0);
    h.tap_run();
  } else {
    h.run_cycles(kHoldCycles);
  }
  if (!h.guard_tripped()) h.fail("%s: trip not held", what);
  h.drain();
  if (count_records(h, vox::kRecTrip, vox::kTripCauseSystemReset) != 1)
    h.fail("%s: no TRIP record with cause system reset", what);
  // The window closes before Test-Logic-Reset hands the pins back.
  window = false;
  h.set_edge_hook(nullptr);
  h.tms_reset(5);
  h.tap_run();
  *violations += bad;
  if (!h.run_until([&h] { return !h.guard_tripped(); }, kReleaseWait))
    h.fail("%s: no release after Test-Logic-Reset", what);
  h.drain();
  if (count_records(h, vox::kRecRelease, 0) != 1) h.fail("%s: no RELEASE record", what);
}

// ---- rst_sys while the pins are not owned: no trip.
void reset_not_owned(Harness& h) {
  h.ir_scan(h.params().sample_op, vox::kRunIdle);
  for (int bit = 0; bit < 40; ++bit) h.queue_bit(false, 0);
  h.run_cycles(30);
  h.set_rst_sys(true);
  h.run_cycles(kResetHoldCycles + 1);
  h.set_rst_sys(false);
  h.tap_run();
  h.run_cycles(100);
  if (h.guard_tripped()) h.fail("rst_sys under SAMPLE/PRELOAD: guard tripped");
  h.tms_reset(5);
  h.tap_run();
  h.drain();
}

// ---- tck period of threshold + 4 (must trip while tck runs) and
// threshold - 4 (must not).
void period_margin(Harness& h, uint32_t threshold, double* worst_plus, int* trips_minus,
                   int* missed_plus) {
  if (!h.commit_threshold(threshold)) h.fail("threshold %u refused", threshold);
  for (int plus = 1; plus >= 0; --plus) {
    const double period = plus ? threshold + 4.0 : threshold - 4.0;
    h.set_tck_cycles(8);
    h.set_stop_high(h.chance(0.5));
    h.ir_scan(h.params().extest_op, vox::kRunIdle);
    h.tap_run();
    h.set_tck_cycles(period);
    // A random sub-cycle phase for the slow edges.
    h.resume_tck_at(h.now() + h.tck_period() / 2 + 300 + h.rand_below(2000));
    const int trips_before = h.guard_trip_edges();
    for (int bit = 0; bit < 6; ++bit) h.queue_bit(false, h.rand_below(2));
    h.tap_run();
    const int trips = h.guard_trip_edges() - trips_before;
    if (plus) {
      if (trips == 0) {
        ++*missed_plus;
        h.fail("threshold %u: no trip at a tck period of threshold + 4", threshold);
      } else {
        *worst_plus = std::max(*worst_plus, h.last_trip_latency_from_rise());
      }
    } else {
      *trips_minus += trips;
      if (trips) h.fail("threshold %u: trip at a tck period of threshold - 4", threshold);
      if (!h.run_until([&h] { return h.guard_tripped(); }, threshold + kTripSlack))
        h.fail("threshold %u: no trip after tck stopped", threshold);
    }
    h.drain();
    h.take_delivered();
    h.set_tck_cycles(8);
    release(h, plus ? "period threshold + 4" : "period threshold - 4");
  }
}

// ---- tck resumes after a trip without a reset: override, tdo_oe low and
// guard_tripped are held until Test-Logic-Reset.
void resume_after_trip(Harness& h) {
  if (!h.commit_threshold(64)) h.fail("threshold 64 refused");
  h.set_tck_cycles(8);
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.goto_state(vox::kShiftDr);
  h.tap_run();
  if (!h.run_until([&h] { return h.guard_tripped(); }, 64 + kTripSlack)) h.fail("resume: no trip");
  uint64_t shift_cycles = 0;
  int unsafe = 0;
  h.set_edge_hook([&] {
    if (h.tck_model().tdo_oe) ++shift_cycles;
    if (!pads_safe(h) || !h.guard_tripped()) ++unsafe;
  });
  // Resume in Shift-DR, then full scans and an IR scan.
  for (int bit = 0; bit < 30; ++bit) h.queue_bit(false, h.rand_below(2));
  h.goto_state(vox::kRunIdle);
  h.dr_scan(random_bits(h, cells_of(h)), vox::kRunIdle);
  const size_t first = h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.dr_scan(random_bits(h, cells_of(h)), vox::kRunIdle);
  h.tap_run();
  h.set_edge_hook(nullptr);
  // Capture-IR: 01 in bits [1:0], guard tripped in bit 2.
  constexpr uint32_t kCaptureTripped = 0x5;
  if (h.tdo_word(first, h.params().ir_len) != kCaptureTripped)
    h.fail("resume: Capture-IR %02x, expected %02x with the guard tripped",
           h.tdo_word(first, h.params().ir_len), kCaptureTripped);
  if (shift_cycles == 0) h.fail("resume: no shift cycles seen");
  if (unsafe) h.fail("resume: %d cycles with the pins unsafe, tdo_oe high or the guard released", unsafe);
  h.figure("resume_unsafe_cycles", unsafe, "0", unsafe == 0);
  release(h, "resume after trip");
}

// ---- a trip released by trst_n with tck stopped (the release does not wait
// for tck; the TAP_RESET record does), and by the shortest Test-Logic-Reset
// dwell at the 4:1 clock ratio.
void other_releases(Harness& h) {
  if (!h.commit_threshold(64)) h.fail("threshold 64 refused");
  h.set_tck_cycles(8);
  h.set_stop_high(h.chance(0.5));
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.tap_run();
  if (!h.run_until([&h] { return h.guard_tripped(); }, 64 + kTripSlack)) h.fail("trst release: no trip");
  h.drain();
  h.take_delivered();
  h.set_trst(true);
  if (!h.run_until([&h] { return !h.guard_tripped(); }, kReleaseWait))
    h.fail("trst_n with tck stopped did not release the trip");
  h.run_cycles(kTrstHoldCycles);
  h.set_trst(false);
  h.drain();
  if (count_records(h, vox::kRecRelease, 0) != 1) h.fail("trst release: no RELEASE record");
  h.goto_state(vox::kRunIdle);
  h.tap_run();
  h.drain();
  if (count_records(h, vox::kRecTapReset, vox::kResetCauseTrst) != 1)
    h.fail("trst release: no TAP_RESET record (cause trst_n) once tck ran");

  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.tap_run();
  if (!h.run_until([&h] { return h.guard_tripped(); }, 64 + kTripSlack)) h.fail("short dwell: no trip");
  h.drain();
  h.take_delivered();
  // Four clk_sys cycles a tck period: Test-Logic-Reset lasts one period.
  h.set_tck_cycles(4);
  h.goto_state(vox::kTestLogicReset);
  h.queue_bit(false, 0);
  h.queue_bit(false, 0);
  h.tap_run();
  h.set_tck_cycles(8);
  if (!h.run_until([&h] { return !h.guard_tripped(); }, kReleaseWait))
    h.fail("a one-period Test-Logic-Reset at 4:1 did not release the trip");
  h.drain();
  if (count_records(h, vox::kRecRelease, 0) != 1) h.fail("short dwell: no RELEASE record");
}

}  // namespace

int main(int argc, char** argv) {
  Harness h(argc, argv);
  h.start();
  // Random back-pressure on m_evt; drain() makes the sink ready.
  h.set_ready(Harness::kReadyRandom, 0.6);
  h.set_tck_cycles(8);

  trst_in_update_dr(h, true);
  trst_in_update_dr(h, false);

  int violations = 0;
  if (!h.commit_threshold(64)) h.fail("threshold 64 refused");
  reset_in_extest(h, true, false, &violations);
  reset_in_extest(h, false, false, &violations);
  if (!h.commit_threshold(64)) h.fail("threshold 64 refused");
  reset_in_extest(h, false, true, &violations);
  reset_not_owned(h);
  h.figure("reset_unsafe_cycles", violations, "0", violations == 0);

  double worst_plus = -1e9;
  int trips_minus = 0, missed_plus = 0;
  const uint32_t thresholds[] = {64, 500, 1500};
  for (uint32_t threshold : thresholds)
    period_margin(h, threshold, &worst_plus, &trips_minus, &missed_plus);
  printf("FIGURE trip_latency_at_period_threshold_plus_4 max=%.2f target=threshold+4 missed=%d\n",
         worst_plus, missed_plus);
  if (missed_plus || worst_plus > 4) h.fail("trip at threshold + 4 late or missing");
  h.figure("trips_at_period_threshold_minus_4", trips_minus, "0", trips_minus == 0);

  resume_after_trip(h);
  other_releases(h);
  h.finish("test_corner");
}
