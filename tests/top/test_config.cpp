// Top-level configuration test of vox_scan (the specification, Configuration):
// commit latency, COMMIT swept across the EXTEST crossing and judged by a trip,
// every CFG_ERROR, poison, DISCARD, READ/READBACK of either set, STATUS across
// guard states, the commit count and the stall counter, rst_sys in operation
// and the config word rate. Expected records come from a CfgModel fed the same words.
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "top_harness.h"
#include "verilated_syms.h"

namespace {

using vox::CfgModel;
using vox::Harness;

// 50 MHz tck against the 400 MHz clk_sys of the requirements.
constexpr double kTckCycles = 8.0;
// Thresholds of the two sets of the sweep; their trip windows do not overlap.
constexpr uint32_t kOldThreshold = 96;
constexpr uint32_t kNewThreshold = 160;
constexpr uint32_t kWorkThreshold = 120;
constexpr uint64_t kCommitLatencyTarget = 4;
// Spec, Latency budget: the trip lands at S + T with e1 + 1 <= S <= e1 + 2 and
// 0 < e1 - t0 <= 1, so more than T + 1 and at most T + 3 cycles after the last
// tck rising edge t0; the requirement's bound is T + 4.
constexpr double kTripEarliestOverThreshold = 1.0;
constexpr double kTripLatestOverThreshold = 4.0;
constexpr int kSweepBefore = 8;
constexpr int kSweepAfter = 8;
constexpr int kSweepRetries = 4;
constexpr int kLatencySamples = 24;
constexpr int kRateWords = 64;
constexpr uint64_t kWatchdogCycles = 1800000;
// Readback: thresholds of the random set and of the ARMED phase, and the
// stall-counter READs taken while ARMED.
constexpr uint32_t kStallMinThresholdForRead = 64;
constexpr uint32_t kReadbackLongThreshold = 50000;
constexpr int kStallReads = 8;
constexpr uint64_t kRecordWaitCycles = 400;
constexpr int kRstSysCycles = 6;
// tck edge phases inside a clk_sys period for the sweep, in percent.
constexpr int kSweepPhases[] = {10, 50, 90};

// Read-only view of the active set and cfg_lock through the nets that
// top_public.vlt makes visible; found by name in the Verilated scope table.
class ActiveSetProbe {
 public:
  struct Snapshot {
    uint64_t safe_o = 0;
    uint64_t safe_oe = 0;
    uint64_t threshold = 0;
    uint64_t lock = 0;
    bool operator==(const Snapshot& other) const {
      return safe_o == other.safe_o && safe_oe == other.safe_oe && threshold == other.threshold;
    }
    bool operator!=(const Snapshot& other) const { return !(*this == other); }
  };

  bool attach(std::string* why) {
    const VerilatedScopeNameMap* scopes = Verilated::threadContextp()->scopeNameMap();
    if (!scopes) {
      *why = "the model has no scope table";
      return false;
    }
    for (const auto& entry : *scopes) {
      const VerilatedScope* scope = entry.second;
      VerilatedVar* threshold = scope->varFind("stall_threshold");
      if (!threshold) continue;
      safe_o_ = scope->varFind("safe_o");
      safe_oe_ = scope->varFind("safe_oe");
      threshold_ = threshold;
      lock_ = scope->varFind("cfg_lock");
      if (!safe_o_ || !safe_oe_ || !lock_) {
        *why = "safe_o, safe_oe or cfg_lock is not public";
        return false;
      }
      for (const VerilatedVar* var : {safe_o_, safe_oe_, threshold_, lock_}) {
        if (!readable(var)) {
          *why = std::string("net ") + var->name() + " is wider than 64 bits";
          return false;
        }
      }
      return true;
    }
    *why = "stall_threshold is not public (build with tests/top/top_public.vlt)";
    return false;
  }

  Snapshot read() const {
    Snapshot snap;
    snap.safe_o = value(safe_o_);
    snap.safe_oe = value(safe_oe_);
    snap.threshold = value(threshold_);
    snap.lock = value(lock_);
    return snap;
  }

 private:
  static bool readable(const VerilatedVar* var) {
    switch (var->vltype()) {
      case VLVT_UINT8:
      case VLVT_UINT16:
      case VLVT_UINT32:
      case VLVT_UINT64: return true;
      default: return false;
    }
  }
  static uint64_t value(const VerilatedVar* var) {
    const void* data = var->datap();
    switch (var->vltype()) {
      case VLVT_UINT8: return *static_cast<const uint8_t*>(data);
      case VLVT_UINT16: return *static_cast<const uint16_t*>(data);
      case VLVT_UINT32: return *static_cast<const uint32_t*>(data);
      case VLVT_UINT64: return *static_cast<const uint64_t*>(data);
      default: return 0;
    }
  }

  const VerilatedVar* safe_o_ = nullptr;
  const VerilatedVar* safe_oe_ = nullptr;
  const VerilatedVar* threshold_ = nullptr;
  const VerilatedVar* lock_ = nullptr;
};

struct PinSet {
  std::vector<uint8_t> safe_o;
  std::vector<uint8_t> safe_oe;
  uint32_t threshold = 0;
};

class ConfigTest {
 public:
  ConfigTest(int argc, char** argv) : harness_(argc, argv), ref_(harness_.params()) {}

  void run() {
    harness_.start();
    // Whatever the output register held before rst_sys took effect.
    harness_.take_delivered();
    harness_.set_tck_cycles(kTckCycles);
    harness_.set_ready(Harness::kReadyAlways);
    std::string why;
    if (!probe_.attach(&why)) {
      harness_.fail("active-set probe unavailable: %s", why.c_str());
      harness_.finish("top-config");
    }
    to_run_idle();
    settle();
    harness_.take_delivered();  // power-up TAP_RESET, checked by the harness

    commit_latency();
    watchdog("commit latency");
    commit_sweep();
    watchdog("commit sweep");
    error_words();
    watchdog("error words");
    poison_and_lock();
    watchdog("poison and lock");
    discard_and_read();
    watchdog("discard and read");
    readback();
    watchdog("readback");
    reset_in_operation();
    watchdog("rst_sys in operation");
    word_rate();
    watchdog("word rate");
    random_words();
    watchdog("random words");
    settle();
    if (!expected_cfg_.empty())
      harness_.fail("%zu expected config records never arrived, first %s",
                    expected_cfg_.size(), expected_cfg_.front().describe().c_str());
    harness_.finish("top-config");
  }

 private:
  // ------------------------------------------------------------ plumbing
  void watchdog(const char* phase) {
    if (harness_.cycle() > kWatchdogCycles) {
      harness_.fail("watchdog: %" PRIu64 " cycles spent by the end of %s", harness_.cycle(),
                    phase);
      harness_.finish("top-config");
    }
  }

  // Sends a word; lock is the cfg_lock the model decides it with.
  void send(uint32_t word, bool lock) {
    harness_.cfg_send(word);
    if (auto record = ref_.apply(word, lock)) expected_cfg_.push_back(*record);
  }

  // Compares delivered config records with the model's, in order; keeps
  // them for the readback checks.
  void collect() {
    for (uint32_t record : harness_.take_delivered()) {
      if (vox::record_source(record) != vox::kSrcCfg) continue;
      cfg_records_.push_back(record);
      if (expected_cfg_.empty()) {
        harness_.fail("unexpected config record 0x%08x", record);
        continue;
      }
      const vox::RecordMatch expected = expected_cfg_.front();
      expected_cfg_.pop_front();
      if (!expected.matches(record))
        harness_.fail("config record 0x%08x, model expects %s", record,
                      expected.describe().c_str());
    }
  }

  void settle() {
    if (!harness_.cfg_wait(4000)) harness_.fail("config words not taken within 4000 cycles");
    if (!harness_.drain(4000)) harness_.fail("event path not drained within 4000 cycles");
    collect();
  }

  void to_run_idle() {
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
  }

  // TAP back to Run-Test/Idle through Test-Logic-Reset; waits for the release.
  void tap_reset_and_release() {
    harness_.tms_reset();
    harness_.tap_run();
    if (!harness_.run_until([this] { return !harness_.guard_tripped(); }, 200))
      harness_.fail("guard still tripped 200 cycles after Test-Logic-Reset");
    to_run_idle();
    settle();
  }

  uint32_t bank_mask(int bank) const { return ref_.bank_mask(bank); }

  PinSet random_set(uint32_t threshold) {
    PinSet set;
    const int pins = harness_.params().n_bidir;
    set.safe_o.resize(pins);
    set.safe_oe.resize(pins);
    for (int pin = 0; pin < pins; ++pin) {
      set.safe_o[pin] = harness_.rand32() & 1u;
      set.safe_oe[pin] = harness_.rand32() & 1u;
    }
    set.threshold = threshold;
    return set;
  }

  static PinSet inverted(const PinSet& set, uint32_t threshold) {
    PinSet other = set;
    for (auto& bit : other.safe_o) bit ^= 1u;
    for (auto& bit : other.safe_oe) bit ^= 1u;
    other.threshold = threshold;
    return other;
  }

  void write_set(const PinSet& set) {
    for (int bank = 0; bank < harness_.params().n_banks(); ++bank) {
      send(vox::cfg_word(vox::kCfgSafeOBase + bank, ref_.bank_bits(set.safe_o, bank)), false);
      send(vox::cfg_word(vox::kCfgSafeOeBase + bank, ref_.bank_bits(set.safe_oe, bank)), false);
    }
    send(vox::cfg_word(vox::kCfgThreshold, set.threshold), false);
  }

  void commit_unlocked() { send(vox::cfg_word(vox::kCfgCommit, 0), false); }

  // READ of every field; READBACK values come from the model's active set.
  void read_all() {
    for (int bank = 0; bank < harness_.params().n_banks(); ++bank) {
      send(vox::cfg_word(vox::kCfgReadBit | (vox::kCfgSafeOBase + bank), 0), false);
      send(vox::cfg_word(vox::kCfgReadBit | (vox::kCfgSafeOeBase + bank), 0), false);
    }
    send(vox::cfg_word(vox::kCfgReadBit | vox::kCfgThreshold, 0), false);
    settle();
  }

  // The design's active set must be the model's whole active set.
  void check_active(const char* where) {
    const ActiveSetProbe::Snapshot snap = probe_.read();
    const uint64_t model_o = harness_.mask_of(ref_.active.safe_o);
    const uint64_t model_oe = harness_.mask_of(ref_.active.safe_oe);
    if (snap.safe_o != model_o || snap.safe_oe != model_oe ||
        snap.threshold != ref_.active.threshold) {
      harness_.fail("%s: active set safe_o 0x%" PRIx64 " safe_oe 0x%" PRIx64
                    " threshold %" PRIu64 ", model 0x%" PRIx64 " 0x%" PRIx64 " %u",
                    where, snap.safe_o, snap.safe_oe, snap.threshold, model_o, model_oe,
                    ref_.active.threshold);
    }
  }

  // ------------------------------------------------------------ latency
  // Handshake edge to the edge at which the active set changes.
  void commit_latency() {
    uint64_t worst = 0;
    int measured = 0;
    for (int sample = 0; sample < kLatencySamples; ++sample) {
      // A new threshold each time, so that every commit changes the set.
      const uint32_t threshold =
          vox::kStallMinThreshold + (ref_.active.threshold + 1 + harness_.rand_below(4000)) %
                                        100000;
      PinSet set = random_set(threshold);
      write_set(set);
      settle();
      const ActiveSetProbe::Snapshot before = probe_.read();
      const uint64_t shakes = harness_.cfg_handshakes();
      commit_unlocked();
      const uint64_t limit = harness_.cycle() + 100;
      while (harness_.cfg_handshakes() == shakes && harness_.cycle() < limit)
        harness_.run_cycles(1);
      if (harness_.cfg_handshakes() == shakes) {
        harness_.fail("COMMIT not taken within 100 cycles");
        return;
      }
      const uint64_t handshake = harness_.last_cfg_handshake_cycle();
      while (probe_.read() == before && harness_.cycle() < handshake + 50)
        harness_.run_cycles(1);
      if (probe_.read() == before) {
        harness_.fail("COMMIT taken at cycle %" PRIu64 " never reached the active set",
                      handshake);
        continue;
      }
      const uint64_t latency = harness_.cycle() - handshake;
      worst = std::max(worst, latency);
      ++measured;
      settle();
      check_active("after a timed COMMIT");
    }
    std::printf("FIGURE commit_latency_cycles max=%" PRIu64 " target=%" PRIu64 "\n", worst,
                kCommitLatencyTarget);
    if (measured != kLatencySamples)
      harness_.fail("commit latency measured on %d of %d commits", measured, kLatencySamples);
    if (worst > kCommitLatencyTarget)
      harness_.fail("commit latency %" PRIu64 " cycles, target %" PRIu64, worst,
                    kCommitLatencyTarget);
    harness_.note("commit latency %" PRIu64 " cycles (harness figure %" PRIu64 ")", worst,
                  harness_.last_commit_latency());
  }

  // ------------------------------------------------------------ sweep
  void poll() { harness_.run_cycles(1); }

  // Index of the first clk_sys rising edge strictly after time; clk_sys has
  // a fixed period and edge cycle() is the last one run.
  int64_t edge_after(uint64_t time) const {
    const int64_t period = static_cast<int64_t>(harness_.clk_period());
    const int64_t last_edge = static_cast<int64_t>(harness_.next_clk_rise()) - period;
    const int64_t delta = static_cast<int64_t>(time) - last_edge;
    const int64_t whole = delta >= 0 ? delta / period : -((-delta + period - 1) / period);
    return static_cast<int64_t>(harness_.cycle()) + whole + 1;
  }

  struct SweepOutcome {
    bool valid = false;
    int offset = 0;
    bool accepted = false;
  };

  // One COMMIT aimed at cycle crossing + offset, where crossing is the edge
  // after e1 (the first clk_sys edge after the Update-IR falling edge that
  // loads EXTEST): the earliest edge at which the synchronizer output changes.
  SweepOutcome sweep_point(int offset, int phase_percent, int lag) {
    SweepOutcome outcome;
    const uint64_t period = harness_.clk_period();
    const uint64_t tck_period = harness_.tck_period();
    PinSet old_set = random_set(kOldThreshold);
    PinSet new_set = inverted(old_set, kNewThreshold);
    write_set(old_set);
    commit_unlocked();
    settle();
    check_active("old set committed");
    write_set(new_set);
    settle();

    // Place every tck edge at a fixed phase of the clk_sys period; stop tck
    // high or low by turns.
    harness_.set_stop_high(harness_.chance(0.5));
    harness_.resume_tck_at(harness_.next_clk_rise() + period * phase_percent / 100);
    harness_.ir_scan(harness_.params().extest_op, vox::kRunIdle);
    if (!harness_.run_until([this] { return harness_.tck_model().state == vox::kExit1Ir; },
                            400)) {
        harness_.fail("sweep: TAP never reached Exit1-IR");
        return outcome;
    }
    // Exit1-IR -> Update-IR on the next rising edge; the latch loads on the
    // falling edge half a period later.
    const uint64_t exit1_rise = harness_.last_tck_edge();
    const uint64_t update_fall = exit1_rise + tck_period + tck_period / 2;
    const int64_t e1_predicted = edge_after(update_fall);
    const int64_t target = e1_predicted + 1 + offset;
    const int64_t send_cycle = target - 1 - lag;
    if (send_cycle <= static_cast<int64_t>(harness_.cycle())) {
      harness_.fail("sweep: offset %d cannot be reached (send cycle %" PRId64
                    " is not after %" PRIu64 ")",
                    offset, send_cycle, harness_.cycle());
      return outcome;
    }
    int64_t e1_seen = 0;
    uint64_t handshake = 0;
    uint64_t lock_rise = 0;
    const uint64_t shakes = harness_.cfg_handshakes();
    bool sent = false;
    const uint64_t limit = harness_.cycle() + 80;
    while (harness_.cycle() < limit && (handshake == 0 || e1_seen == 0 || lock_rise == 0 ||
                                        harness_.cycle() < handshake + 3)) {
      if (!sent && static_cast<int64_t>(harness_.cycle()) == send_cycle) {
        harness_.cfg_send(vox::cfg_word(vox::kCfgCommit, 0));
        sent = true;
      }
      poll();
      // The latch loads on a falling edge: the last edge is that one while
      // tck is low, which gives its exact time.
      if (e1_seen == 0 && harness_.tck_model().instr_extest && !harness_.tck_level())
        e1_seen = edge_after(harness_.last_tck_edge());
      if (lock_rise == 0 && probe_.read().lock) lock_rise = harness_.cycle();
      if (handshake == 0 && harness_.cfg_handshakes() != shakes)
        handshake = harness_.last_cfg_handshake_cycle();
    }
    if (!sent || handshake == 0 || e1_seen == 0) {
      harness_.fail("sweep: offset %d: sent %d, handshake %" PRIu64 ", e1 %" PRId64, offset,
                    sent, handshake, e1_seen);
      return outcome;
    }
    if (e1_seen != e1_predicted)
      harness_.note("sweep: e1 predicted %" PRId64 ", seen %" PRId64, e1_predicted, e1_seen);
    const int64_t crossing = e1_seen + 1;
    outcome.offset = static_cast<int>(static_cast<int64_t>(handshake) - crossing);

    // The decision: COMMIT or CFG_ERROR locked, nothing else.
    uint32_t decision = 0;
    bool decided = false;
    const uint64_t record_limit = harness_.cycle() + kRecordWaitCycles;
    while (!decided && harness_.cycle() < record_limit) {
      poll();
      for (uint32_t record : harness_.take_delivered()) {
        if (vox::record_source(record) != vox::kSrcCfg) continue;
        if (decided) {
          harness_.fail("sweep: second config record 0x%08x", record);
          continue;
        }
        decision = record;
        decided = true;
      }
    }
    if (!decided) {
      harness_.fail("sweep: no record for the COMMIT at offset %d", outcome.offset);
      return outcome;
    }
    outcome.accepted = vox::record_type(decision) == vox::kRecCommit;
    const auto expected = ref_.apply(vox::cfg_word(vox::kCfgCommit, 0), !outcome.accepted);
    if (!expected || !expected->matches(decision)) {
      harness_.fail("sweep: offset %d: record 0x%08x, model expects %s", outcome.offset,
                    decision, expected ? expected->describe().c_str() : "none");
    }
    // Spec, Pipeline and ready: lock is sampled in the cycle before h + 1 and
    // rises at the synchronizer output edge S, which is crossing or
    // crossing + 1. So h <= crossing - 1 commits and h >= crossing + 1 is refused.
    if (outcome.offset <= -1 && !outcome.accepted)
      harness_.fail("sweep: COMMIT %d cycles before the crossing refused (cfg_lock rose at "
                    "%" PRIu64 ", handshake %" PRIu64 ", e1 %" PRId64 ")",
                    -outcome.offset, lock_rise, handshake, e1_seen);
    if (outcome.offset >= 1 && outcome.accepted)
      harness_.fail("sweep: COMMIT %d cycles after the crossing accepted (cfg_lock rose at "
                    "%" PRIu64 ", handshake %" PRIu64 ", e1 %" PRId64 ")",
                    outcome.offset, lock_rise, handshake, e1_seen);

    // tck has stopped in Run-Test/Idle: the guard trips on whichever set is
    // active.
    const uint64_t trip_limit = harness_.cycle() + kNewThreshold + 200;
    uint64_t trip_time = 0;
    while (harness_.cycle() < trip_limit) {
      if (harness_.guard_tripped()) {
        trip_time = harness_.next_clk_rise() - period;
        break;
      }
      poll();
    }
    const uint64_t last_rise = harness_.last_tck_rise();
    if (trip_time == 0) {
      harness_.fail("sweep: no trip within %u cycles", kNewThreshold + 200);
      return outcome;
    }
    if (last_rise <= exit1_rise) {
      harness_.fail("sweep: last tck rising edge not observed");
      return outcome;
    }
    const double latency =
        static_cast<double>(trip_time - last_rise) / static_cast<double>(period);
    const PinSet& winner = outcome.accepted ? new_set : old_set;
    const PinSet& loser = outcome.accepted ? old_set : new_set;
    const uint32_t pads_o = harness_.pad_o();
    const uint32_t pads_oe = harness_.pad_oe();
    const bool pads_winner = pads_o == harness_.mask_of(winner.safe_o) &&
                             pads_oe == harness_.mask_of(winner.safe_oe);
    const bool pads_loser = pads_o == harness_.mask_of(loser.safe_o) &&
                            pads_oe == harness_.mask_of(loser.safe_oe);
    auto in_window = [latency](uint32_t threshold) {
      return latency > static_cast<double>(threshold) + kTripEarliestOverThreshold &&
             latency <= static_cast<double>(threshold) + kTripLatestOverThreshold;
    };
    if (!pads_winner) {
      harness_.fail("sweep: offset %d %s: pads o=0x%x oe=0x%x are %s, expected the %s set "
                    "o=0x%x oe=0x%x",
                    outcome.offset, outcome.accepted ? "committed" : "refused", pads_o,
                    pads_oe, pads_loser ? "the other set" : "a mix",
                    outcome.accepted ? "new" : "old", harness_.mask_of(winner.safe_o),
                    harness_.mask_of(winner.safe_oe));
    }
    if (!in_window(winner.threshold)) {
      harness_.fail("sweep: offset %d: trip %.2f cycles after the last tck rising edge, "
                    "threshold of the %s set is %u%s",
                    outcome.offset, latency, outcome.accepted ? "new" : "old",
                    winner.threshold, in_window(loser.threshold) ? " (the other set's)" : "");
    }
    if (harness_.tdo_oe()) harness_.fail("sweep: tdo_oe high while tripped");
    harness_.note("sweep: offset %+d phase %d%%: %s, cfg_lock rose at crossing %+" PRId64
                  ", trip %.2f cycles after the last tck rise",
                  outcome.offset, phase_percent, outcome.accepted ? "committed" : "refused",
                  static_cast<int64_t>(lock_rise) - crossing, latency);
    tap_reset_and_release();
    check_active("after a sweep point");
    outcome.valid = true;
    return outcome;
  }

  void commit_sweep() {
    int accepted = 0;
    int refused = 0;
    // A word sent after edge c is offered from edge c + 1 and taken at c + 2.
    int lag = 1;
    for (int phase : kSweepPhases) {
      for (int offset = -kSweepBefore; offset <= kSweepAfter; ++offset) {
        bool hit = false;
        for (int attempt = 0; attempt < kSweepRetries && !hit; ++attempt) {
          const int errors_before = harness_.errors();
          SweepOutcome outcome = sweep_point(offset, phase, lag);
          if (!outcome.valid) return;
          if (outcome.accepted)
            ++accepted;
          else
            ++refused;
          hit = outcome.offset == offset;
          if (!hit) {
            // The driver's delay from cfg_send to the handshake differs from
            // the guess: correct it and aim again.
            lag += outcome.offset - offset;
            harness_.note("sweep: aimed at %d, landed at %d; lag now %d", offset,
                          outcome.offset, lag);
          }
          if (harness_.errors() != errors_before) return;
        }
        if (!hit) {
          harness_.fail("sweep: offset %d at phase %d%% never reached", offset, phase);
          return;
        }
      }
    }
    harness_.note("sweep: %d offsets x %zu phases, %d committed, %d refused",
                  kSweepBefore + kSweepAfter + 1, sizeof kSweepPhases / sizeof kSweepPhases[0],
                  accepted, refused);
  }

  // ------------------------------------------------------------ errors
  // Each bad word: a good write before it must be dropped by the poison, the
  // word gives its CFG_ERROR, the poisoned COMMIT reloads the shadow, and a
  // COMMIT after it commits the old set again.
  void error_words() {
    const int banks = harness_.params().n_banks();
    const uint32_t beyond = static_cast<uint32_t>(banks);
    struct BadWord {
      uint32_t word;
      uint32_t code;
      const char* what;
    };
    std::vector<BadWord> words = {
        {vox::cfg_word(0x30, 0), vox::kCfgBadIndex, "unknown index 0x30"},
        {vox::cfg_word(0x42, 0), vox::kCfgBadIndex, "unknown index 0x42"},
        {vox::cfg_word(0x7F, 0), vox::kCfgBadIndex, "unknown index 0x7f"},
        {vox::cfg_word(0x21, 100), vox::kCfgBadIndex, "unknown index 0x21"},
        {vox::cfg_word(0x30, 0xFFFFFF), vox::kCfgBadIndex, "bad index before bad value"},
        {vox::cfg_word(vox::kCfgReadBit | 0x7F, 0), vox::kCfgBadIndex, "READ of 0x7f"},
        {vox::cfg_word(0xF0, 0), vox::kCfgBadIndex, "shadow READ of STATUS"},
        {vox::cfg_word(0xF1, 0), vox::kCfgBadIndex, "shadow READ of the commit count"},
        {vox::cfg_word(0xF2, 0), vox::kCfgBadIndex, "shadow READ of the stall counter"},
        {vox::cfg_word(0xF3, 0), vox::kCfgBadIndex, "shadow READ of 0x33"},
        {vox::cfg_word(0xE1, 0), vox::kCfgBadIndex, "shadow READ of 0x21"},
        {vox::cfg_word(0xB3, 0), vox::kCfgBadIndex, "READ of 0x33"},
        {vox::cfg_word(0xBF, 0), vox::kCfgBadIndex, "READ of 0x3f"},
        {vox::cfg_word(vox::kCfgCommitCount, 0), vox::kCfgBadIndex,
         "write of the commit count"},
        {vox::cfg_word(vox::kCfgStallCount, 5), vox::kCfgBadIndex,
         "write of the stall counter"},
        {vox::cfg_word(vox::kCfgReadBit | vox::kCfgStatus, 1), vox::kCfgBadValue,
         "READ of STATUS with value 1"},
        {vox::cfg_word(vox::kCfgReadBit | vox::kCfgShadowBit | vox::kCfgThreshold, 0x800000),
         vox::kCfgBadValue, "shadow READ with value bit 23"},
        {vox::cfg_word(vox::kCfgThreshold, 63), vox::kCfgThresholdLow, "threshold 63"},
        {vox::cfg_word(vox::kCfgThreshold, 0), vox::kCfgThresholdLow, "threshold 0"},
        {vox::cfg_word(vox::kCfgThreshold, 0x100000 | 200), vox::kCfgBadValue,
         "threshold bit 20"},
        {vox::cfg_word(vox::kCfgThreshold, 0x800000 | 10), vox::kCfgBadValue,
         "threshold bit 23 before threshold low"},
        {vox::cfg_word(vox::kCfgSafeOBase, 0x010000), vox::kCfgBadValue, "safe_o bit 16"},
        {vox::cfg_word(vox::kCfgSafeOeBase, 0x800000), vox::kCfgBadValue, "safe_oe bit 23"},
        {vox::cfg_word(vox::kCfgCommit, 1), vox::kCfgBadValue, "COMMIT value 1"},
        {vox::cfg_word(vox::kCfgDiscard, 0x400000), vox::kCfgBadValue, "DISCARD value"},
        {vox::cfg_word(vox::kCfgReadBit | vox::kCfgThreshold, 1), vox::kCfgBadValue,
         "READ value 1"},
    };
    if (beyond < 16) {
      words.push_back({vox::cfg_word(vox::kCfgSafeOBase + beyond, 0), vox::kCfgBadIndex,
                       "safe_o bank beyond N_BIDIR"});
      words.push_back({vox::cfg_word(vox::kCfgSafeOeBase + beyond, 1), vox::kCfgBadIndex,
                       "safe_oe bank beyond N_BIDIR"});
      words.push_back({vox::cfg_word(vox::kCfgReadBit | (vox::kCfgSafeOBase + beyond), 0),
                       vox::kCfgBadIndex, "READ of a bank beyond N_BIDIR"});
      words.push_back({vox::cfg_word(vox::kCfgReadBit | (vox::kCfgSafeOeBase + beyond), 0),
                       vox::kCfgBadIndex, "READ of an oe bank beyond N_BIDIR"});
      words.push_back({vox::cfg_word(vox::kCfgReadBit | vox::kCfgShadowBit |
                                         (vox::kCfgSafeOBase + beyond),
                                     0),
                       vox::kCfgBadIndex, "shadow READ of a bank beyond N_BIDIR"});
      words.push_back({vox::cfg_word(vox::kCfgReadBit | vox::kCfgShadowBit |
                                         (vox::kCfgSafeOeBase + beyond),
                                     0),
                       vox::kCfgBadIndex, "shadow READ of an oe bank beyond N_BIDIR"});
    }
    const int last_bank = banks - 1;
    const uint32_t partial = ~bank_mask(last_bank) & 0xFFFFu;
    if (partial != 0) {
      words.push_back({vox::cfg_word(vox::kCfgSafeOBase + last_bank, partial),
                       vox::kCfgBadValue, "safe_o bits beyond N_BIDIR"});
    }
    for (const BadWord& bad : words) {
      const CfgModel before = ref_;
      // The model alone sets the expected code; the table names the rule.
      if (ref_.static_error(bad.word) != bad.code)
        harness_.fail("model gives code %u for %s, the table says %u",
                      ref_.static_error(bad.word), bad.what, bad.code);
      send(vox::cfg_word(vox::kCfgThreshold, 64 + harness_.rand_below(1000)), false);
      send(bad.word, false);
      commit_unlocked();  // poisoned: code 5, shadow reloads
      commit_unlocked();  // commits the reloaded (old) shadow
      settle();
      if (ref_.active != before.active)
        harness_.fail("model active set changed after %s", bad.what);
      check_active(bad.what);
      read_all();
    }
  }

  // Poison takes precedence over locked; a locked COMMIT keeps the shadow.
  // The pins stay owned from here to the Test-Logic-Reset below, so cfg_lock
  // is 1 throughout, whether or not the guard trips meanwhile.
  void poison_and_lock() {
    harness_.ir_scan(harness_.params().extest_op, vox::kRunIdle);
    harness_.tap_run();
    harness_.run_cycles(8);
    if (!harness_.pins_owned()) harness_.fail("EXTEST does not own the pins");
    send(vox::cfg_word(0x30, 0), true);
    send(vox::cfg_word(vox::kCfgCommit, 0), true);  // poisoned over locked: 5
    const uint32_t kept = 64 + harness_.rand_below(2000);
    send(vox::cfg_word(vox::kCfgThreshold, kept), true);
    send(vox::cfg_word(vox::kCfgCommit, 0), true);  // locked: 4, shadow kept
    settle();
    if (!probe_.read().lock) harness_.fail("cfg_lock low while EXTEST owns the pins");
    tap_reset_and_release();
    harness_.run_cycles(10);
    commit_unlocked();  // the kept shadow lands now
    settle();
    if (ref_.active.threshold != kept)
      harness_.fail("model: kept threshold %u not active", kept);
    check_active("after the retried COMMIT");
    read_all();

    // Locked by a trip: COMMIT while TRIPPED and the TAP back in Run-Test/Idle
    // under another instruction is still refused.
    send(vox::cfg_word(vox::kCfgThreshold, kWorkThreshold), false);
    commit_unlocked();
    settle();
    harness_.ir_scan(harness_.params().extest_op, vox::kRunIdle);
    harness_.tap_run();
    if (!harness_.run_until([this] { return harness_.guard_tripped(); }, kWorkThreshold + 100))
      harness_.fail("no trip with threshold %u", kWorkThreshold);
    harness_.ir_scan(harness_.params().sample_op, vox::kRunIdle);
    harness_.tap_run();
    harness_.run_cycles(10);
    if (!harness_.guard_tripped()) harness_.fail("Update-IR released the trip");
    send(vox::cfg_word(vox::kCfgThreshold, kWorkThreshold + 8), true);
    send(vox::cfg_word(vox::kCfgCommit, 0), true);  // locked by TRIPPED: 4
    settle();
    tap_reset_and_release();
    send(vox::cfg_word(vox::kCfgDiscard, 0), false);
    settle();
    check_active("after a COMMIT refused while tripped");
  }

  void discard_and_read() {
    // DISCARD drops pending writes.
    const CfgModel before = ref_;
    write_set(random_set(64 + harness_.rand_below(5000)));
    send(vox::cfg_word(vox::kCfgDiscard, 0), false);
    commit_unlocked();
    settle();
    if (ref_.active != before.active) harness_.fail("model: DISCARD did not drop the writes");
    check_active("after DISCARD and COMMIT");
    // DISCARD clears the poison.
    send(vox::cfg_word(0x33, 0), false);
    send(vox::cfg_word(vox::kCfgDiscard, 0), false);
    send(vox::cfg_word(vox::kCfgThreshold, kWorkThreshold + 4), false);
    commit_unlocked();  // not poisoned any more: commits
    settle();
    check_active("after DISCARD cleared the poison");
    // READ of every field with a fresh random set.
    write_set(random_set(64 + harness_.rand_below(5000)));
    commit_unlocked();
    settle();
    read_all();
    check_active("after READ of every field");
  }

  // ------------------------------------------------------------ readback
  // One READ on its own; returns the READBACK value (or fails). The record is
  // also checked against the model by collect() and by the harness.
  uint32_t read_value(uint32_t index, const char* what, uint64_t* handshake = nullptr) {
    settle();
    cfg_records_.clear();
    const uint64_t shakes = harness_.cfg_handshakes();
    send(vox::cfg_word(index, 0), false);
    settle();
    if (handshake) {
      if (harness_.cfg_handshakes() != shakes + 1)
        harness_.fail("%s: READ 0x%02x not taken once", what, index);
      *handshake = harness_.last_cfg_handshake_cycle();
    }
    for (uint32_t record : cfg_records_) {
      if (vox::record_type(record) == vox::kRecReadback && vox::record_tag(record) == (index & 0x7Fu))
        return vox::record_value(record);
    }
    harness_.fail("%s: no READBACK for READ 0x%02x", what, index);
    return 0;
  }

  // STATUS as the specification lays it out; the test states what it set up.
  void expect_status(uint32_t state, bool lock, bool poisoned, bool owned, const char* what) {
    const uint32_t want = state | (lock ? vox::kStatusLockBit : 0u) |
                          (poisoned ? vox::kStatusPoisonedBit : 0u) |
                          (owned ? vox::kStatusOwnedBit : 0u);
    const uint32_t got = read_value(vox::kCfgReadBit | vox::kCfgStatus, what);
    ++status_reads_;
    if (got != want) {
      ++status_mismatches_;
      harness_.fail("%s: STATUS 0x%05x, expected 0x%05x (state %u, lock %d, poisoned %d, owned %d)",
                    what, got, want, state, lock, poisoned, owned);
    }
  }

  // The stall counter with tck stopped: h - e1 + 0 or + 1 (spec: Latency
  // budget, the counter after edge h; e1 the first clk_sys edge after the
  // last tck rising edge).
  void expect_stall_count(const char* what) {
    uint64_t handshake = 0;
    const uint32_t got = read_value(vox::kCfgReadBit | vox::kCfgStallCount, what, &handshake);
    const uint64_t period = harness_.clk_period();
    const uint64_t e1 = harness_.last_tck_rise() / period + 1;
    const int64_t base = static_cast<int64_t>(handshake) - static_cast<int64_t>(e1);
    const int64_t offset = static_cast<int64_t>(got) - base;
    ++stall_reads_;
    stall_offset_min_ = std::min(stall_offset_min_, offset);
    stall_offset_max_ = std::max(stall_offset_max_, offset);
    if (base < 8) harness_.fail("%s: stall counter read too close to the last tck edge", what);
    if (offset < 0 || offset > 1)
      harness_.fail("%s: stall counter %u, expected %" PRId64 " or %" PRId64
                    " (handshake %" PRIu64 ", e1 %" PRIu64 ")",
                    what, got, base, base + 1, handshake, e1);
  }

  // Shadow and active READs of every field around a COMMIT; the commit
  // count; STATUS in IDLE, poisoned, ARMED under EXTEST, TRIPPED after a
  // stall and TRIPPED with the pins back with the core; the stall counter
  // in ARMED and TRIPPED and saturated.
  void readback() {
    settle();
    const int banks = harness_.params().n_banks();
    const PinSet old_set{ref_.active.safe_o, ref_.active.safe_oe, ref_.active.threshold};
    const PinSet set = random_set(kStallMinThresholdForRead + harness_.rand_below(20000));
    write_set(set);
    settle();
    auto check_fields = [&](const PinSet& want, bool shadow, const char* what) {
      const uint32_t read_bit = vox::kCfgReadBit | (shadow ? vox::kCfgShadowBit : 0u);
      for (int bank = 0; bank < banks; ++bank) {
        const uint32_t o = read_value(read_bit | (vox::kCfgSafeOBase + bank), what);
        const uint32_t oe = read_value(read_bit | (vox::kCfgSafeOeBase + bank), what);
        if (o != ref_.bank_bits(want.safe_o, bank) || oe != ref_.bank_bits(want.safe_oe, bank))
          harness_.fail("%s: bank %d reads o=0x%04x oe=0x%04x, written 0x%04x/0x%04x", what,
                        bank, o, oe, ref_.bank_bits(want.safe_o, bank),
                        ref_.bank_bits(want.safe_oe, bank));
      }
      const uint32_t threshold = read_value(read_bit | vox::kCfgThreshold, what);
      if (threshold != want.threshold)
        harness_.fail("%s: threshold reads %u, written %u", what, threshold, want.threshold);
    };
    // Written, not committed: the shadow has it, the active set does not.
    check_fields(set, true, "shadow READ before COMMIT");
    check_fields(old_set, false, "active READ before COMMIT");
    const uint32_t count_before = read_value(vox::kCfgReadBit | vox::kCfgCommitCount, "count");
    commit_unlocked();
    settle();
    check_fields(set, false, "active READ after COMMIT");
    check_fields(set, true, "shadow READ after COMMIT");
    const uint32_t count_after = read_value(vox::kCfgReadBit | vox::kCfgCommitCount, "count");
    if (count_after != ((count_before + 1) & vox::kCommitCountMask) || count_after != ref_.commit_count)
      harness_.fail("commit count %u after a COMMIT, %u before it (model %u)", count_after,
                    count_before, ref_.commit_count);
    check_active("after the readback COMMIT");

    // IDLE, then poisoned, then clean again.
    expect_status(vox::kGuardIdle, false, false, false, "IDLE");
    send(vox::cfg_word(0x33, 0), false);
    expect_status(vox::kGuardIdle, false, true, false, "IDLE, poisoned");
    send(vox::cfg_word(vox::kCfgDiscard, 0), false);
    expect_status(vox::kGuardIdle, false, false, false, "IDLE after DISCARD");

    // ARMED: EXTEST with tck stopped below a long threshold.
    send(vox::cfg_word(vox::kCfgThreshold, kReadbackLongThreshold), false);
    commit_unlocked();
    settle();
    harness_.ir_scan(harness_.params().extest_op, vox::kRunIdle);
    harness_.tap_run();
    harness_.run_cycles(16);
    expect_status(vox::kGuardArmed, true, false, true, "ARMED under EXTEST");
    for (int read = 0; read < kStallReads; ++read) {
      harness_.run_cycles(harness_.rand_below(300));
      expect_stall_count("stall counter, ARMED");
    }
    if (harness_.guard_tripped()) harness_.fail("readback: tripped below the threshold");
    tap_reset_and_release();

    // TRIPPED after a stall, with the pins owned and then back with the core.
    send(vox::cfg_word(vox::kCfgThreshold, kWorkThreshold), false);
    commit_unlocked();
    settle();
    harness_.ir_scan(harness_.params().extest_op, vox::kRunIdle);
    harness_.tap_run();
    if (!harness_.run_until([this] { return harness_.guard_tripped(); }, kWorkThreshold + 100))
      harness_.fail("readback: no trip with threshold %u", kWorkThreshold);
    harness_.run_cycles(8);
    expect_status(vox::kGuardTripped, true, false, true, "TRIPPED");
    expect_stall_count("stall counter, TRIPPED");
    harness_.ir_scan(harness_.params().sample_op, vox::kRunIdle);
    harness_.tap_run();
    harness_.run_cycles(16);
    expect_status(vox::kGuardTripped, true, false, false, "TRIPPED, SAMPLE loaded");
    harness_.run_cycles(harness_.rand_below(200));
    expect_stall_count("stall counter, TRIPPED under SAMPLE");
    tap_reset_and_release();
    harness_.run_cycles(8);
    expect_status(vox::kGuardIdle, false, false, false, "IDLE after the release");

    // The counter saturates at 2^20 - 1 and runs in IDLE too.
    harness_.set_random_inputs(false);
    harness_.run_cycles(vox::kStallCountMax + 16);
    harness_.set_random_inputs(true);
    const uint32_t saturated =
        read_value(vox::kCfgReadBit | vox::kCfgStallCount, "saturated stall counter");
    if (saturated != vox::kStallCountMax)
      harness_.fail("stall counter %u after 2^20 cycles without tck, expected %u", saturated,
                    vox::kStallCountMax);

    const bool stall_met = stall_reads_ > 0 && stall_offset_min_ >= 0 && stall_offset_max_ <= 1;
    std::printf("FIGURE readback_stall_count_offset min=%" PRId64 " max=%" PRId64
                " target=0..1 reads=%d %s\n",
                stall_offset_min_, stall_offset_max_, stall_reads_, stall_met ? "met" : "MISSED");
    std::printf("FIGURE readback_status_mismatches value=%d target=0 reads=%d %s\n",
                status_mismatches_, status_reads_, status_mismatches_ == 0 ? "met" : "MISSED");
    send(vox::cfg_word(vox::kCfgDiscard, 0), false);
    settle();
  }

  // rst_sys in operation: both sets back to the parameters, count cleared.
  void reset_in_operation() {
    write_set(random_set(kWorkThreshold));
    commit_unlocked();
    write_set(random_set(300));  // pending in the shadow, lost by the reset
    settle();
    harness_.set_rst_sys(true);
    harness_.run_cycles(kRstSysCycles);
    harness_.set_rst_sys(false);
    harness_.run_cycles(4);
    ref_.reset();
    expected_cfg_.clear();
    check_active("after rst_sys");
    read_all();
    if (read_value(vox::kCfgReadBit | vox::kCfgCommitCount, "count after rst_sys") != 0)
      harness_.fail("commit count not 0 after rst_sys");
    write_set(random_set(kWorkThreshold));
    commit_unlocked();  // count restarts at 1
    settle();
    check_active("first COMMIT after rst_sys");
  }

  // ------------------------------------------------------------ rate
  // Writes make no record, so one is taken on every edge.
  void word_rate() {
    const uint64_t shakes = harness_.cfg_handshakes();
    harness_.set_cfg_gap_probability(0.0);
    for (int word = 0; word < kRateWords; ++word) {
      const int bank = static_cast<int>(harness_.rand_below(harness_.params().n_banks()));
      switch (harness_.rand_below(3)) {
        case 0:
          send(vox::cfg_word(vox::kCfgSafeOBase + bank, harness_.rand32() & bank_mask(bank)),
               false);
          break;
        case 1:
          send(vox::cfg_word(vox::kCfgSafeOeBase + bank, harness_.rand32() & bank_mask(bank)),
               false);
          break;
        default:
          send(vox::cfg_word(vox::kCfgThreshold, 64 + harness_.rand_below(100000)), false);
          break;
      }
    }
    uint64_t first = 0;
    uint64_t last = 0;
    const uint64_t limit = harness_.cycle() + 20 * kRateWords;
    while (harness_.cfg_handshakes() < shakes + kRateWords && harness_.cycle() < limit) {
      const uint64_t count = harness_.cfg_handshakes();
      harness_.run_cycles(1);
      if (harness_.cfg_handshakes() != count) {
        if (first == 0) first = harness_.last_cfg_handshake_cycle();
        last = harness_.last_cfg_handshake_cycle();
      }
    }
    const uint64_t taken = harness_.cfg_handshakes() - shakes;
    const double rate =
        first ? static_cast<double>(taken) / static_cast<double>(last - first + 1) : 0.0;
    std::printf("FIGURE cfg_words_per_cycle value=%.3f target=1\n", rate);
    if (taken != kRateWords)
      harness_.fail("%" PRIu64 " of %d words taken", taken, kRateWords);
    if (rate < 1.0) harness_.fail("config words per cycle %.3f, target 1", rate);
    send(vox::cfg_word(vox::kCfgDiscard, 0), false);
    settle();
  }

  // ------------------------------------------------------------ random
  // Random words, good and bad, with random gaps and sink back-pressure;
  // the pins stay core-owned so the lock is known to be 0.
  void random_words() {
    harness_.set_cfg_gap_probability(0.3);
    harness_.set_ready(Harness::kReadyRandom, 0.5);
    for (int word = 0; word < 300; ++word) {
      const uint32_t kind = harness_.rand_below(10);
      const int bank = static_cast<int>(harness_.rand_below(harness_.params().n_banks() + 1));
      uint32_t index = 0;
      uint32_t value = 0;
      switch (kind) {
        case 0: index = vox::kCfgSafeOBase + bank; value = harness_.rand32() & 0xFFFFu; break;
        case 1: index = vox::kCfgSafeOeBase + bank; value = harness_.rand32() & 0xFFFFu; break;
        case 2: index = vox::kCfgThreshold; value = harness_.rand32() & 0xFFFFFu; break;
        case 3: index = vox::kCfgThreshold; value = harness_.rand_below(128); break;
        case 4: index = vox::kCfgCommit; break;
        case 5: index = vox::kCfgDiscard; break;
        case 6: index = vox::kCfgReadBit | (harness_.rand32() & 0x7Fu); break;
        case 7: index = vox::kCfgReadBit | vox::kCfgThreshold; break;
        case 8: index = harness_.rand32() & 0xFFu; value = harness_.rand32() & 0xFFFFFFu; break;
        default: index = vox::kCfgCommit; value = harness_.chance(0.2) ? 1u : 0u; break;
      }
      send(vox::cfg_word(index, value), false);
      if (harness_.chance(0.1)) {
        harness_.run_cycles(harness_.rand_below(20));
        collect();
      }
    }
    harness_.set_ready(Harness::kReadyAlways);
    harness_.set_cfg_gap_probability(0.0);
    settle();
    check_active("after random words");
  }

  Harness harness_;
  CfgModel ref_;
  ActiveSetProbe probe_;
  std::deque<vox::RecordMatch> expected_cfg_;
  std::vector<uint32_t> cfg_records_;
  // Readback figures: the stall counter READ minus h - e1 (spec window 0..1).
  int64_t stall_offset_min_ = INT64_MAX;
  int64_t stall_offset_max_ = INT64_MIN;
  int stall_reads_ = 0;
  int status_reads_ = 0;
  int status_mismatches_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  ConfigTest test(argc, argv);
  test.run();
  return 1;  // finish() exits
}
