// tck faster than f_clk_sys / 4 (spec: Latency budget, Aliasing): with EXTEST
// loaded and tck then stopped high or low, the guard must still trip within
// threshold + 4 cycles of the last tck edge; aliasing may only make it trip
// earlier, and a trip while tck still runs is allowed but counted. Ratios
// f_clk_sys / f_tck of 3, 2 and 1.5 with the tck phase swept over the clk_sys
// period, then 1.5 with jitter and 1 and 0.5, where toggles do cancel in the
// synchronizer.
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;
using vox::TapState;

struct Ratio {
  double clk_per_tck;  // f_clk_sys / f_tck
  double jitter;       // peak-to-peak per half period, clk_sys cycles
  bool required;       // one of the ratios the requirement names
};
const Ratio kRatios[] = {
    {3.0, 0.0, true}, {2.0, 0.0, true}, {1.5, 0.0, true},
    {1.5, 1.2, false}, {1.0, 0.0, false}, {0.5, 0.0, false},
};
// Phases of the first tck edge inside the clk_sys period, in sixteenths.
constexpr int kPhases = 16;
const uint32_t kThresholds[] = {64, 150};
// States tck stops in, EXTEST loaded; one per case, in turn.
const TapState kStopStates[] = {
    vox::kRunIdle, vox::kShiftDr, vox::kPauseDr, vox::kExit1Dr,
    vox::kUpdateDr, vox::kSelectDr, vox::kShiftIr, vox::kPauseIr,
};
constexpr int kStopStateCount = sizeof kStopStates / sizeof kStopStates[0];
constexpr double kBoundOverThreshold = 4.0;
constexpr uint64_t kTripWaitSlack = 64;
constexpr uint64_t kReleaseWaitCycles = 64;
constexpr double kSlowTckCycles = 8.0;
constexpr int kTrafficBits = 24;
constexpr uint64_t kWatchdogCycles = 2000000;

struct RatioStats {
  int cases = 0;
  int trips_running = 0;
  int trips_stopped = 0;
  int missed = 0;
  double latency_edge_max = -1e9;
  double latency_rise_max = -1e9;
  double latency_rise_min = 1e9;
  uint64_t tck_rises = 0;
  uint64_t toggles_seen = 0;
};

std::vector<uint8_t> random_bits(Harness& h, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = h.rand_below(2);
  return bits;
}

class FastTckTest {
 public:
  FastTckTest(int argc, char** argv) : h_(argc, argv) {}

  void run() {
    h_.start();
    h_.allow_early_trips(true);
    std::vector<uint8_t> safe_o(h_.params().n_bidir), safe_oe(h_.params().n_bidir);
    for (auto& bit : safe_o) bit = h_.rand_below(2);
    for (auto& bit : safe_oe) bit = h_.rand_below(2);
    if (!h_.commit_safe_set(safe_o, safe_oe)) h_.fail("safe set commit refused");
    // Activity as the clk_sys edges sample it: a toggle that no edge sees
    // has cancelled with the next one.
    h_.set_edge_hook([this] {
      const bool level = h_.tck_model().activity;
      if (level != sampled_activity_) ++toggles_seen_;
      sampled_activity_ = level;
    });
    int state_index = 0;
    for (uint32_t threshold : kThresholds) {
      h_.set_tck_cycles(kSlowTckCycles);
      if (!h_.commit_threshold(threshold)) h_.fail("threshold %u refused", threshold);
      for (size_t ratio = 0; ratio < sizeof kRatios / sizeof kRatios[0]; ++ratio) {
        for (int phase = 0; phase < kPhases; ++phase) {
          for (int high = 0; high < 2; ++high) {
            const TapState state = kStopStates[state_index++ % kStopStateCount];
            one_case(kRatios[ratio], &stats_[ratio], threshold, phase, high != 0, state);
            if (h_.cycle() > kWatchdogCycles) {
              h_.fail("watchdog: %llu cycles", static_cast<unsigned long long>(h_.cycle()));
              h_.finish("test_fasttck");
            }
          }
        }
      }
    }
    h_.set_edge_hook(nullptr);
    report();
    h_.finish("test_fasttck");
  }

 private:
  void one_case(const Ratio& ratio, RatioStats* stats, uint32_t threshold, int phase,
                bool stop_high, TapState state) {
    char what[160];
    snprintf(what, sizeof what, "ratio %.2f jitter %.1f, threshold %u, phase %d/16, %s, stopped %s",
             ratio.clk_per_tck, ratio.jitter, threshold, phase, vox::tap_state_name(state),
             stop_high ? "high" : "low");
    const uint64_t period = h_.clk_period();
    h_.set_tck_cycles(ratio.clk_per_tck, ratio.jitter);
    h_.set_stop_high(stop_high);
    h_.resume_tck_at(h_.next_clk_rise() + 4 * period + period * phase / kPhases);
    const int trips_before = h_.guard_trip_edges();
    const uint64_t rises_before = h_.tck_model().rises;
    const uint64_t seen_before = toggles_seen_;
    // EXTEST, then shift traffic, then the stop state.
    h_.ir_scan(h_.params().extest_op, vox::kRunIdle);
    // Long enough that tck runs for more than the threshold: a guard that
    // aliases all the way trips while tck still runs.
    const int traffic = std::max(kTrafficBits, static_cast<int>((threshold + kTripWaitSlack) /
                                                                  ratio.clk_per_tck));
    h_.dr_scan(random_bits(h_, traffic), vox::kRunIdle);
    if (state == vox::kShiftIr || state == vox::kPauseIr) {
      // A few IR shifts first; the stop leaves EXTEST in the latch (no
      // Update-IR follows before Test-Logic-Reset).
      h_.goto_state(vox::kShiftIr);
      for (int bit = 0; bit < 3; ++bit) h_.queue_bit(false, (h_.params().extest_op >> bit) & 1u);
    }
    h_.goto_state(state);
    h_.tap_run();
    ++stats->cases;
    stats->tck_rises += h_.tck_model().rises - rises_before;
    if (h_.tck_model().state != state) h_.fail("%s: TAP stopped in %s", what,
                                               vox::tap_state_name(h_.tck_model().state));
    if (h_.guard_trip_edges() != trips_before) {
      // Tripped while tck ran: allowed outside the ratio, counted. The pins
      // are safe from then on, which the harness checks every cycle.
      ++stats->trips_running;
      if (h_.pad_o() != h_.expected_safe_o() || h_.pad_oe() != h_.expected_safe_oe())
        h_.fail("%s: tripped while running but the pads are not the safe set", what);
    } else {
      if (!h_.pins_owned()) h_.fail("%s: EXTEST does not own the pins at the stop", what);
      const int stall_trips = h_.stall_trips();
      const bool tripped =
          h_.run_until([this] { return h_.guard_tripped(); }, threshold + kTripWaitSlack);
      if (!tripped || h_.stall_trips() != stall_trips + 1) {
        ++stats->missed;
        h_.fail("%s: no stall trip within threshold + %llu cycles (seed %u)", what,
                static_cast<unsigned long long>(kTripWaitSlack), h_.seed());
      } else {
        ++stats->trips_stopped;
        const double from_edge = h_.last_trip_latency();
        const double from_rise = h_.last_trip_latency_from_rise();
        stats->latency_edge_max = std::max(stats->latency_edge_max, from_edge);
        stats->latency_rise_max = std::max(stats->latency_rise_max, from_rise);
        stats->latency_rise_min = std::min(stats->latency_rise_min, from_rise);
        if (from_edge > kBoundOverThreshold || from_rise > kBoundOverThreshold)
          h_.fail("%s: trip %.2f cycles after the last tck edge (%.2f after the last rise), "
                  "beyond threshold + 4 (seed %u)",
                  what, from_edge, from_rise, h_.seed());
        if (h_.pad_o() != h_.expected_safe_o() || h_.pad_oe() != h_.expected_safe_oe())
          h_.fail("%s: pads not in the safe set after the trip", what);
        if (h_.tdo_oe()) h_.fail("%s: tdo_oe high after the trip", what);
      }
    }
    stats->toggles_seen += toggles_seen_ - seen_before;
    // Release at the specification's tck rate.
    h_.set_tck_cycles(kSlowTckCycles);
    h_.tms_reset(5);
    h_.tap_run();
    if (!h_.run_until([this] { return !h_.guard_tripped(); }, kReleaseWaitCycles))
      h_.fail("%s: no release after Test-Logic-Reset", what);
    h_.drain();
  }

  void report() {
    int missed = 0, running = 0;
    double required_max = -1e9;
    for (size_t ratio = 0; ratio < sizeof kRatios / sizeof kRatios[0]; ++ratio) {
      const Ratio& r = kRatios[ratio];
      const RatioStats& s = stats_[ratio];
      char name[96];
      snprintf(name, sizeof name, "fasttck_ratio_%.2f_jitter_%.1f", r.clk_per_tck, r.jitter);
      if (s.trips_stopped > 0) {
        printf("FIGURE %s_trip_latency_from_rise min=%.2f max=%.2f target=threshold+4 %s\n",
               name, s.latency_rise_min, s.latency_rise_max,
               s.latency_rise_max <= kBoundOverThreshold ? "met" : "MISSED");
        printf("FIGURE %s_trip_latency_from_last_edge max=%.2f target=threshold+4 %s\n", name,
               s.latency_edge_max, s.latency_edge_max <= kBoundOverThreshold ? "met" : "MISSED");
      } else {
        printf("FIGURE %s_trip_latency_from_rise value=none target=threshold+4 (every case "
               "tripped while tck ran)\n",
               name);
      }
      printf("FIGURE %s_trips_while_running value=%d target=allowed(counted) cases=%d\n", name,
             s.trips_running, s.cases);
      printf("FIGURE %s_missed_trips value=%d target=0 %s\n", name, s.missed,
             s.missed == 0 ? "met" : "MISSED");
      // Toggles no clk_sys edge saw: the aliasing the test provoked.
      const uint64_t cancelled = s.tck_rises > s.toggles_seen ? s.tck_rises - s.toggles_seen : 0;
      printf("FIGURE %s_toggles_cancelled value=%llu of=%llu target=none\n", name,
             static_cast<unsigned long long>(cancelled),
             static_cast<unsigned long long>(s.tck_rises));
      missed += s.missed;
      running += s.trips_running;
      if (r.required) required_max = std::max(required_max, s.latency_rise_max);
      if (r.required && s.trips_stopped == 0 && s.trips_running == 0)
        h_.fail("ratio %.2f: no case measured", r.clk_per_tck);
    }
    h_.note("guard model: %llu trips earlier than the activity it saw allows",
            static_cast<unsigned long long>(h_.guard_model().early_trips()));
    h_.figure("fasttck_missed_trips", missed, "0", missed == 0);
    h_.figure("fasttck_required_ratios_trip_latency_max", required_max, "threshold+4",
              required_max <= kBoundOverThreshold);
    printf("FIGURE fasttck_trips_while_running value=%d target=allowed(counted)\n", running);
  }

  Harness h_;
  RatioStats stats_[sizeof kRatios / sizeof kRatios[0]];
  bool sampled_activity_ = false;
  uint64_t toggles_seen_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  FastTckTest test(argc, argv);
  test.run();
  return 1;  // finish() exits
}
