// SAMPLE/PRELOAD never disturbs the system (spec: Pad multiplexer, Stall
// guard): with tck far slower than the stall threshold and random core values
// every cycle, the pads follow the core on every clk_sys cycle, nothing trips,
// tdo_oe follows a normal scan, and the BSR captures the core and the pads.
#include <cstdio>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;

constexpr uint32_t kThreshold = 100;
// tck half periods of 3 to 9 thresholds: every level outlasts the threshold.
constexpr uint32_t kSlowMinCycles = 3 * kThreshold;
constexpr uint32_t kSlowSpanCycles = 6 * kThreshold;
constexpr int kScans = 3;
// Stops in the middle of a scan, each several thresholds long.
constexpr uint64_t kStopCycles = 10 * kThreshold;

std::vector<uint8_t> random_bits(Harness& h, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = h.rand_below(2);
  return bits;
}

}  // namespace

int main(int argc, char** argv) {
  Harness h(argc, argv);
  h.start();
  const int cells = 3 * h.params().n_bidir + h.params().n_in;

  // A safe set unlike any core value pattern, so that an override would show.
  std::vector<uint8_t> safe_o(h.params().n_bidir), safe_oe(h.params().n_bidir);
  for (int pin = 0; pin < h.params().n_bidir; ++pin) {
    safe_o[pin] = pin & 1;
    safe_oe[pin] = 1;
  }
  if (!h.commit_safe_set(safe_o, safe_oe)) h.fail("safe set commit refused");
  if (!h.commit_threshold(kThreshold)) h.fail("threshold %u refused", kThreshold);

  uint64_t cycles = 0, pad_mismatches = 0, shift_cycles = 0, shift_oe_cycles = 0;
  bool sample_seen = false;
  h.set_edge_hook([&] {
    // Direct statement of the spec, independent of the model: under
    // SAMPLE/PRELOAD the pads are the core's.
    if (!h.tck_model().instr_sample) return;
    sample_seen = true;
    ++cycles;
    if (h.pad_o() != h.core_o() || h.pad_oe() != h.core_oe() || h.guard_tripped()) {
      if (pad_mismatches++ < 5)
        h.fail("SAMPLE: pads %04x/%04x, core %04x/%04x, guard_tripped %d", h.pad_o(), h.pad_oe(),
               h.core_o(), h.core_oe(), h.guard_tripped());
    }
    if (h.core_i() != h.pad_i()) h.fail("core_i differs from pad_i");
    // tdo_oe as the TAP drives it in a normal scan (retimed on the falling
    // edge in Shift-xR), never dropped by the guard.
    if (h.tck_model().tdo_oe) {
      ++shift_cycles;
      if (h.tdo_oe()) ++shift_oe_cycles;
    }
  });

  h.set_tck_cycles(8);
  h.ir_scan(h.params().sample_op, vox::kRunIdle);
  h.tap_run();
  const uint64_t tdo_checks_before = h.tdo_checks();

  for (int scan = 0; scan < kScans; ++scan) {
    const double half = kSlowMinCycles + h.rand_below(kSlowSpanCycles);
    h.set_tck_cycles(2 * half, half / 4);
    h.set_stop_high(scan & 1);
    // Capture the core and pads, shift a random pattern through, update the
    // latches (PRELOAD); the tck model checks every TDO bit against the
    // captured values.
    h.dr_scan(random_bits(h, cells), vox::kRunIdle);
    h.tap_run();
    // A stop in Shift-DR, then one in Pause-DR, both far above the threshold.
    h.dr_scan(random_bits(h, cells / 2), vox::kPauseDr);
    h.tap_run();
    h.run_cycles(kStopCycles);
    h.goto_state(vox::kShiftDr);
    h.tap_run();
    h.run_cycles(kStopCycles);
    for (int bit = 0; bit < cells; ++bit) h.queue_bit(bit + 1 == cells, h.rand_below(2));
    h.goto_state(vox::kRunIdle);
    h.tap_run();
    h.run_cycles(kStopCycles);
  }
  // The latches hold the last PRELOAD; the pads still follow the core.
  h.set_edge_hook(nullptr);
  if (!sample_seen) h.fail("SAMPLE/PRELOAD never became the active instruction");
  const uint64_t bsr_bits = h.tdo_checks() - tdo_checks_before;
  h.drain();
  h.figure("sample_pad_mismatch_cycles", static_cast<double>(pad_mismatches), "0",
           pad_mismatches == 0);
  h.figure("sample_trips", h.guard_trip_edges() + h.trips_seen(), "0",
           h.guard_trip_edges() == 0 && h.trips_seen() == 0);
  h.figure("sample_tdo_oe_in_shift_cycles", static_cast<double>(shift_oe_cycles),
           "every shift cycle", shift_cycles > 0 && shift_oe_cycles == shift_cycles);
  h.note("%llu SAMPLE cycles, %llu BSR bits compared with the model",
         static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(bsr_bits));
  if (bsr_bits < static_cast<uint64_t>(kScans) * cells) h.fail("too few BSR bits compared");
  h.finish("test_sample");
}
