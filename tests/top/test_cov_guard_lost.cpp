// Top-level test of a RELEASE record that carries lost = 1 (the specification,
// Trip and release records): behind a blocked sink a TRIP and a RELEASE wait
// in their slots, the next TRIP meets a full slot and is dropped, the sink
// drains both slots, and the RELEASE that follows is the next guard record,
// so it carries lost = 1. Several rounds at random tck periods and waits.
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;

constexpr uint32_t kThreshold = 80;
constexpr uint64_t kTripWaitCycles = kThreshold + 100;
constexpr uint64_t kReleaseWaitCycles = 100;
constexpr uint64_t kQuietCycles = 40;
constexpr uint64_t kDrainLimitCycles = 4000;
// Cycle watchdog of the test itself, well above what the rounds need.
constexpr uint64_t kWatchdogCycles = 200000;
constexpr int kRounds = 4;
// tck periods in clk_sys cycles, no faster than f_clk_sys / 4.
constexpr uint32_t kMinTckCycles = 4;
constexpr uint32_t kTckCycleSpan = 9;

class GuardLostTest {
 public:
  GuardLostTest(int argc, char** argv) : harness_(argc, argv), ref_(harness_.params()) {}

  void run() {
    harness_.start();
    harness_.take_delivered();
    harness_.set_ready(Harness::kReadyAlways);
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    // The scoreboard starts from a quiet event path; the power-up records are
    // the harness's to check.
    if (!harness_.drain()) harness_.fail("event path not quiet after power-up");
    harness_.take_delivered();
    send(vox::cfg_word(vox::kCfgThreshold, kThreshold));
    send(vox::cfg_word(vox::kCfgCommit, 0));
    drain();

    int release_lost = 0;
    for (int round = 0; round < kRounds; ++round) {
      harness_.set_tck_cycles(kMinTckCycles + harness_.rand_below(kTckCycleSpan));
      guard_records_.clear();
      harness_.set_ready(Harness::kReadyNever);
      stall_trip();
      release();
      // The first TRIP still waits in its slot: this one is dropped.
      stall_trip();
      harness_.run_cycles(harness_.rand_below(200));
      drain();
      release();
      drain();
      const uint32_t trip = vox::make_record(vox::kRecTrip, false, 0, vox::kTripCauseStall);
      const uint32_t rel = vox::make_record(vox::kRecRelease, false, 0, 0);
      const std::vector<uint32_t> expected = {trip, rel, rel | vox::kLostBit};
      if (guard_records_ != expected) {
        harness_.fail("round %d: guard records %s, expected %s", round,
                      describe(guard_records_).c_str(), describe(expected).c_str());
      } else {
        ++release_lost;
      }
      watchdog();
    }

    // Every TCK and config record delivered or reported lost.
    static const char* const kNames[] = {"TCK", "guard", "config"};
    for (int source = vox::kSrcTck; source <= vox::kSrcCfg; ++source) {
      const vox::LostRuleSequence& checker = board_.source(static_cast<vox::RecordSource>(source));
      if (!checker.complete())
        harness_.fail("%zu %s records never delivered and never reported lost", checker.pending(),
                      kNames[source]);
    }
    harness_.figure("release_records_with_lost", release_lost, "4 (one a round)",
                    release_lost == kRounds);
    if (!harness_.drain()) harness_.fail("event path not quiet at the end");
    harness_.finish("top-cov-guard-lost");
  }

 private:
  static std::string describe(const std::vector<uint32_t>& records) {
    std::string text;
    char item[16];
    for (uint32_t record : records) {
      std::snprintf(item, sizeof item, " %08x", record);
      text += item;
    }
    return text.empty() ? " none" : text;
  }

  void watchdog() {
    if (harness_.cycle() > kWatchdogCycles) {
      harness_.fail("watchdog: %" PRIu64 " cycles", harness_.cycle());
      harness_.finish("top-cov-guard-lost");
    }
  }

  // Config words are sent with the pins core-owned and the guard idle.
  void send(uint32_t word) {
    harness_.cfg_send(word);
    if (auto record = ref_.apply(word, false)) board_.expect(*record);
  }

  // EXTEST with tck stopped: an UPDATE_IR record, then a stall trip.
  void stall_trip() {
    harness_.ir_scan(harness_.params().extest_op, vox::kRunIdle);
    board_.expect(vox::RecordMatch(
        vox::make_record(vox::kRecUpdateIr, false, 0, harness_.params().extest_op)));
    harness_.tap_run();
    if (!harness_.run_until([this] { return harness_.guard_tripped(); }, kTripWaitCycles)) {
      harness_.fail("no trip %" PRIu64 " cycles into a stall under EXTEST", kTripWaitCycles);
      return;
    }
    board_.expect(vox::RecordMatch(vox::make_record(vox::kRecTrip, false, 0, vox::kTripCauseStall)));
  }

  // Five TMS = 1 clocks: a TAP_RESET record and the guard's release.
  void release() {
    board_.expect(
        vox::RecordMatch(vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTms)));
    harness_.tms_reset();
    harness_.tap_run();
    if (!harness_.run_until([this] { return !harness_.guard_tripped(); }, kReleaseWaitCycles)) {
      harness_.fail("no release %" PRIu64 " cycles after Test-Logic-Reset", kReleaseWaitCycles);
      return;
    }
    board_.expect(vox::RecordMatch(vox::make_record(vox::kRecRelease, false, 0, 0)));
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
  }

  void absorb() {
    for (uint32_t record : harness_.take_delivered()) {
      if (vox::record_source(record) == vox::kSrcGuard) guard_records_.push_back(record);
      const std::string error = board_.receive(record);
      if (!error.empty()) harness_.fail("scoreboard: %s", error.c_str());
    }
  }

  // Sink ready until the event path has been quiet for a while.
  void drain() {
    harness_.set_ready(Harness::kReadyAlways);
    if (!harness_.cfg_wait(kDrainLimitCycles)) harness_.fail("config words not taken");
    uint64_t quiet_since = harness_.cycle();
    uint64_t total = harness_.delivered_total();
    const uint64_t limit = harness_.cycle() + kDrainLimitCycles;
    while (harness_.cycle() < quiet_since + kQuietCycles && harness_.cycle() < limit) {
      harness_.run_cycles(1);
      if (harness_.delivered_total() != total) {
        total = harness_.delivered_total();
        quiet_since = harness_.cycle();
      }
    }
    if (harness_.cycle() >= limit) harness_.fail("event path not quiet within the limit");
    absorb();
  }

  Harness harness_;
  // Expected records from the stimulus and the config model, checked under
  // the lost rule (the harness keeps its own checks as well).
  vox::CfgModel ref_;
  vox::Scoreboard board_;
  std::vector<uint32_t> guard_records_;
};

}  // namespace

int main(int argc, char** argv) {
  GuardLostTest test(argc, argv);
  test.run();
  return 1;  // finish() exits
}
