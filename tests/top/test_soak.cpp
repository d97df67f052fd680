// Top-level random soak of vox_scan: scans, stalls in any TAP state, config
// words, sink back-pressure, trst_n and rst_sys in operation and random clock
// ratios within the specification's range, every cycle checked against the
// reference model by the harness; ends with a closing record of each source.
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;
using vox::TapState;

constexpr uint64_t kDefaultSoakCycles = 2000000;
constexpr uint64_t kWatchdogMargin = 200000;
// f_tck <= f_clk_sys / 4: no tck period below 4 clk_sys cycles, jitter included.
constexpr double kMinTckCycles = 4.0;
constexpr double kMaxTckCycles = 24.0;
constexpr double kMaxJitterCycles = 2.0;
constexpr uint32_t kMinThreshold = 64;
constexpr uint32_t kThresholdSpan = 160;
constexpr int kMinResetCycles = 4;
constexpr int kResetSpanCycles = 9;

const TapState kAllStates[] = {
    vox::kExit2Dr, vox::kExit1Dr, vox::kShiftDr,  vox::kPauseDr,   vox::kSelectIr, vox::kUpdateDr,
    vox::kCaptureDr, vox::kSelectDr, vox::kExit2Ir, vox::kExit1Ir, vox::kShiftIr, vox::kPauseIr,
    vox::kRunIdle, vox::kUpdateIr, vox::kCaptureIr, vox::kTestLogicReset,
};

class SoakTest {
 public:
  SoakTest(int argc, char** argv) : harness_(argc, argv) {
    soak_cycles_ = kDefaultSoakCycles;
    for (int idx = 1; idx < argc; ++idx) {
      unsigned long long value = 0;
      if (std::sscanf(argv[idx], "+soak_cycles=%llu", &value) == 1) soak_cycles_ = value;
      if (std::string(argv[idx]) == "+verbose") trace_ = true;
    }
  }

  void run() {
    harness_.start();
    random_clock();
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    restore_threshold();
    harness_.drain();
    harness_.take_delivered();

    while (harness_.cycle() < soak_cycles_) {
      step();
      tally(harness_.take_delivered());
      if (harness_.cycle() > soak_cycles_ + kWatchdogMargin) {
        harness_.fail("watchdog: soak ran past %" PRIu64 " cycles",
                      soak_cycles_ + kWatchdogMargin);
        break;
      }
    }
    close_sources();
    report();
    harness_.finish("top-soak");
  }

 private:
  void random_clock() {
    const double jitter = kMaxJitterCycles * (harness_.rand_below(1000) / 1000.0);
    const double span = kMaxTckCycles - kMinTckCycles - jitter;
    const double period = kMinTckCycles + jitter + span * (harness_.rand_below(1000) / 1000.0);
    harness_.set_tck_cycles(period, jitter);
    harness_.set_stop_high(harness_.chance(0.5));
    ++clock_changes_;
  }

  uint32_t random_opcode() {
    const vox::VoxParams& params = harness_.params();
    const uint32_t pick = harness_.rand_below(100);
    if (pick < 40) return params.extest_op;
    if (pick < 60) return params.sample_op;
    if (pick < 72) return params.idcode_op;
    if (pick < 82) return params.bypass_op();
    return harness_.rand32() & params.bypass_op();
  }

  TapState random_end() {
    if (harness_.chance(0.5)) return vox::kRunIdle;
    return kAllStates[harness_.rand_below(16)];
  }

  // A small threshold, so that stalls trip within the soak; the model decides
  // whether the COMMIT lands or is locked.
  void restore_threshold() {
    const uint32_t threshold = kMinThreshold + harness_.rand_below(kThresholdSpan);
    harness_.cfg_send(vox::cfg_word(vox::kCfgDiscard, 0));
    harness_.cfg_send(vox::cfg_word(vox::kCfgThreshold, threshold));
    harness_.cfg_send(vox::cfg_word(vox::kCfgCommit, 0));
  }

  void random_words() {
    const int banks = harness_.params().n_banks();
    const int count = 1 + static_cast<int>(harness_.rand_below(6));
    for (int word = 0; word < count; ++word) {
      const int bank = static_cast<int>(harness_.rand_below(banks + 1));
      uint32_t index = 0;
      uint32_t value = 0;
      switch (harness_.rand_below(12)) {
        // Bank words: within the bank's pins (so that a partly used last
        // bank is written too) or with any of the 16 bits set.
        case 0:
        case 1: index = vox::kCfgSafeOBase + bank; value = bank_value(bank); break;
        case 2:
        case 3: index = vox::kCfgSafeOeBase + bank; value = bank_value(bank); break;
        case 4:
          index = vox::kCfgThreshold;
          value = kMinThreshold - 8 + harness_.rand_below(kThresholdSpan);
          break;
        case 5:
        case 6: index = vox::kCfgCommit; break;
        case 7: index = vox::kCfgDiscard; break;
        // READ of the active or the shadow set.
        case 8: index = vox::kCfgReadBit | (harness_.rand32() & 0x7Fu); break;
        case 9: index = vox::kCfgReadBit | vox::kCfgThreshold; break;
        case 10: index = harness_.rand32() & 0xFFu; value = harness_.rand32() & 0xFFFFFFu; break;
        default: index = vox::kCfgCommit; value = 1u << harness_.rand_below(24); break;
      }
      harness_.cfg_send(vox::cfg_word(index, value));
    }
    ++word_bursts_;
  }

  uint32_t bank_value(int bank) {
    const uint32_t bits = harness_.rand32() & 0xFFFFu;
    return harness_.chance(0.75) ? bits & harness_.cfg_model().bank_mask(bank) : bits;
  }

  std::vector<uint8_t> random_bits(int count) {
    std::vector<uint8_t> bits(count);
    for (auto& bit : bits) bit = harness_.rand32() & 1u;
    return bits;
  }

  void trace(const char* what, uint32_t detail = 0) {
    if (trace_)
      harness_.note("soak step at cycle %" PRIu64 ": %s %u (tap %s)", harness_.cycle(), what,
                    detail, vox::tap_state_name(harness_.planned_state()));
  }

  // One random operation.
  void step() {
    const uint32_t pick = harness_.rand_below(100);
    trace("pick", pick);
    const int cells = harness_.params().n_cells();
    if (pick < 8) {
      random_clock();
    } else if (pick < 30) {
      harness_.ir_scan(random_opcode(), random_end());
      harness_.tap_run();
      ++scans_;
    } else if (pick < 45) {
      const int length = 1 + static_cast<int>(harness_.rand_below(cells + 8));
      harness_.dr_scan(random_bits(length), random_end());
      harness_.tap_run();
      ++scans_;
    } else if (pick < 57) {
      // A stall well short of the threshold or well past it, in whatever
      // state the TAP was left; the guard model allows the window between.
      const uint32_t threshold = harness_.cfg_model().active.threshold;
      const uint64_t limit = std::min<uint64_t>(threshold, 4 * (kMinThreshold + kThresholdSpan));
      const uint64_t length = harness_.chance(0.5) ? 1 + harness_.rand_below(limit / 2)
                                                   : limit + 8 + harness_.rand_below(64);
      harness_.run_cycles(length);
      ++stalls_;
    } else if (pick < 70) {
      random_words();
    } else if (pick < 76) {
      switch (harness_.rand_below(4)) {
        case 0: harness_.set_ready(Harness::kReadyAlways); break;
        case 1: harness_.set_ready(Harness::kReadyNever); break;
        default:
          harness_.set_ready(Harness::kReadyRandom, 0.1 + 0.8 * harness_.rand_below(100) / 100.0);
          break;
      }
      harness_.set_cfg_gap_probability(harness_.chance(0.5) ? 0.0 : 0.4);
    } else if (pick < 81) {
      // trst_n, sometimes in the middle of a scan.
      if (harness_.chance(0.5)) {
        harness_.ir_scan(random_opcode(), random_end());
        harness_.run_cycles(1 + harness_.rand_below(60));
      }
      harness_.set_trst(true);
      harness_.run_cycles(kMinResetCycles + harness_.rand_below(kResetSpanCycles));
      harness_.set_trst(false);
      harness_.tap_run();
      // Bits clocked while trst_n was low did not move the TAP; five TMS = 1
      // clocks bring the driver's planned state and the TAP together again.
      harness_.tms_reset();
      harness_.tap_run();
      ++trst_pulses_;
    } else if (pick < 85) {
      // rst_sys, sometimes while tck runs; the threshold returns to
      // STALL_CYCLES, so a small one is committed again afterwards.
      if (harness_.chance(0.5)) {
        harness_.ir_scan(random_opcode(), random_end());
        harness_.run_cycles(1 + harness_.rand_below(60));
      }
      harness_.set_rst_sys(true);
      harness_.run_cycles(kMinResetCycles + harness_.rand_below(kResetSpanCycles));
      harness_.set_rst_sys(false);
      harness_.tap_run();
      ++rst_pulses_;
      pending_restore_ = true;
    } else if (pick < 92) {
      harness_.tms_reset();
      harness_.tap_run();
    } else {
      // tck kept running in Run-Test/Idle for a while: no trip may come.
      harness_.goto_state(vox::kRunIdle);
      const int bits = 8 + static_cast<int>(harness_.rand_below(40));
      for (int bit = 0; bit < bits; ++bit) harness_.queue_bit(false, harness_.rand32() & 1u);
      harness_.tap_run();
    }
    // Commit a small threshold again once the guard can accept it.
    if (pending_restore_ && !harness_.pins_owned() && !harness_.guard_tripped()) {
      restore_threshold();
      pending_restore_ = false;
    }
    if (harness_.cfg_model().active.threshold > 4 * (kMinThreshold + kThresholdSpan) &&
        !pending_restore_) {
      pending_restore_ = true;
    }
  }

  void tally(const std::vector<uint32_t>& records) {
    for (uint32_t record : records) {
      ++records_;
      if (vox::record_lost(record)) ++lost_records_;
      switch (vox::record_type(record)) {
        case vox::kRecCommit: ++commits_; break;
        case vox::kRecCfgError:
          ++cfg_errors_;
          if (vox::record_value(record) == vox::kCfgLocked) ++locked_;
          break;
        case vox::kRecTrip:
          if (vox::record_value(record) == vox::kTripCauseSystemReset) ++reset_trips_;
          break;
        default: break;
      }
    }
  }

  // Sink ready, the TAP back to Run-Test/Idle, a small threshold, then one
  // TRIP/RELEASE pair and a TAP_RESET, so that any record dropped near the
  // end is reported by a later one of its source.
  void close_sources() {
    harness_.set_ready(Harness::kReadyAlways);
    harness_.set_cfg_gap_probability(0.0);
    harness_.tap_run();
    harness_.tms_reset();
    harness_.tap_run();
    if (!harness_.run_until([this] { return !harness_.guard_tripped(); }, 200))
      harness_.fail("guard still tripped 200 cycles after Test-Logic-Reset");
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    harness_.run_cycles(8);
    harness_.cfg_send(vox::cfg_word(vox::kCfgDiscard, 0));  // clears any poison
    if (!harness_.commit_threshold(kMinThreshold + harness_.rand_below(kThresholdSpan)))
      harness_.fail("closing threshold not committed");
    harness_.ir_scan(harness_.params().extest_op, vox::kRunIdle);
    harness_.tap_run();
    const uint64_t wait = harness_.cfg_model().active.threshold + 100;
    if (!harness_.run_until([this] { return harness_.guard_tripped(); }, wait))
      harness_.fail("closing stall did not trip within %" PRIu64 " cycles", wait);
    harness_.tms_reset();
    harness_.tap_run();
    harness_.drain();
    tally(harness_.take_delivered());
  }

  void report() {
    harness_.note("soak: %" PRIu64 " cycles, %d scans, %d stalls, %d word bursts, %d clock "
                  "changes, %d trst_n, %d rst_sys",
                  harness_.cycle(), scans_, stalls_, word_bursts_, clock_changes_, trst_pulses_,
                  rst_pulses_);
    harness_.note("soak: %" PRIu64 " records, %" PRIu64 " with lost, %" PRIu64 " commits, %" PRIu64
                  " config errors (%" PRIu64 " locked), %d stall trips, %" PRIu64
                  " system-reset trips, %d releases",
                  records_, lost_records_, commits_, cfg_errors_, locked_, harness_.stall_trips(),
                  reset_trips_, harness_.releases_seen());
    if (harness_.stall_trips() > 0)
      harness_.note("soak: stall trip latency minus threshold %.2f .. %.2f cycles",
                    harness_.trip_latency_min(), harness_.trip_latency_max());
    static const char* const kSources[] = {"TCK", "guard", "config"};
    const vox::Scoreboard& board = harness_.scoreboard();
    for (int source = vox::kSrcTck; source <= vox::kSrcCfg; ++source) {
      const auto src = static_cast<vox::RecordSource>(source);
      harness_.note("soak: %s records expected %" PRIu64 ", delivered %" PRIu64
                    ", carried lost %" PRIu64,
                    kSources[source], board.expected(src), board.received(src),
                    board.lost_seen(src));
    }
    // The soak must have exercised what it claims to mix.
    if (board.lost_seen(vox::kSrcTck) == 0) harness_.fail("soak: no TCK record carried lost");
    if (harness_.stall_trips() == 0) harness_.fail("soak: no stall trip");
    if (harness_.releases_seen() == 0) harness_.fail("soak: no release");
    if (trst_pulses_ == 0) harness_.fail("soak: no trst_n pulse");
    if (rst_pulses_ == 0) harness_.fail("soak: no rst_sys pulse");
    if (commits_ == 0) harness_.fail("soak: no COMMIT landed");
    if (cfg_errors_ == 0) harness_.fail("soak: no CFG_ERROR");
  }

  Harness harness_;
  bool trace_ = false;
  uint64_t soak_cycles_ = 0;
  bool pending_restore_ = false;
  int scans_ = 0;
  int stalls_ = 0;
  int word_bursts_ = 0;
  int clock_changes_ = 0;
  int trst_pulses_ = 0;
  int rst_pulses_ = 0;
  uint64_t records_ = 0;
  uint64_t lost_records_ = 0;
  uint64_t commits_ = 0;
  uint64_t cfg_errors_ = 0;
  uint64_t locked_ = 0;
  uint64_t reset_trips_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  SoakTest test(argc, argv);
  test.run();
  return 1;  // finish() exits
}
