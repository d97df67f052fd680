// Top-level event test of vox_scan (the specification, Events): Update-IR bursts at
// clk_sys/4 into a blocked or stuttering sink, guard and config records among
// them, the lost rule and per-source order checked by a scoreboard built from
// the stimulus, arbiter priority, the record rate into a ready sink, guard slot
// reuse in the handover cycle, and the TAP_RESET rules for each kind of entry.
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "top_harness.h"

namespace {

using vox::CfgModel;
using vox::Harness;
using vox::Scoreboard;

// The fastest tck the specification allows: f_tck = f_clk_sys / 4.
constexpr double kFastTckCycles = 4.0;
constexpr uint32_t kThreshold = 80;
constexpr uint64_t kTripWaitCycles = kThreshold + 100;
constexpr uint64_t kReleaseWaitCycles = 100;
constexpr uint64_t kWatchdogCycles = 500000;
constexpr int kBlockedBursts = 6;
constexpr int kBlockedBurstScans = 12;
constexpr int kStutterRounds = 40;
constexpr int kBacklogRounds = 4;
constexpr int kGuardDropTrips = 3;
constexpr int kTrstCycles = 6;
constexpr uint64_t kQuietCycles = 40;

class EventsTest {
 public:
  EventsTest(int argc, char** argv) : harness_(argc, argv), ref_(harness_.params()) {}

  void run() {
    harness_.start();
    // Whatever the output register held before rst_sys took effect.
    harness_.take_delivered();
    harness_.set_tck_cycles(kFastTckCycles);
    harness_.set_ready(Harness::kReadyAlways);
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    drain();
    // Records of the power-up are the harness's to check; this scoreboard
    // starts from a quiet event path.
    harness_.take_delivered();
    send(vox::cfg_word(vox::kCfgThreshold, kThreshold));
    send(vox::cfg_word(vox::kCfgCommit, 0));
    drain();

    // First, from a quiet event path, so that its records are the only ones
    // in flight and a failure is the first reported.
    trst_entry_after_release();
    watchdog("trst_n entry right after a trst_n release");
    blocked_bursts();
    watchdog("blocked bursts");
    backlog_priority_and_rate();
    watchdog("backlog");
    guard_drops();
    watchdog("guard drops");
    guard_slot_handover();
    watchdog("guard slot handover");
    stutter_mix();
    watchdog("stuttering sink");
    close_sources();
    watchdog("closing records");
    final_checks();
    trst_with_tck_running();
    watchdog("trst_n with tck running");
    tlr_entry_rules();
    watchdog("Test-Logic-Reset entries");
    harness_.finish("top-events");
  }

 private:
  // ------------------------------------------------------------ stimulus
  void watchdog(const char* phase) {
    absorb();
    harness_.note("%s done at cycle %" PRIu64, phase, harness_.cycle());
    if (harness_.cycle() > kWatchdogCycles) {
      harness_.fail("watchdog: %" PRIu64 " cycles spent by the end of %s", harness_.cycle(),
                    phase);
      harness_.finish("top-events");
    }
  }

  uint32_t ir_mask() const { return harness_.params().bypass_op(); }

  // An IR scan: one UPDATE_IR with the new latch contents.
  void scan_ir(uint32_t opcode) {
    harness_.ir_scan(opcode, vox::kRunIdle);
    board_.expect(vox::make_record(vox::kRecUpdateIr, false, 0, opcode & ir_mask()));
  }

  // Opcodes other than EXTEST in a cyclic order with a random start and
  // stride: any run of up to 31 consecutive scans has distinct values, so a
  // record with lost = 1 names one expected record soon and a mismatch is
  // reported where it happens.
  uint32_t random_core_opcode() {
    if (opcodes_.empty()) {
      for (uint32_t opcode = 0; opcode <= ir_mask(); ++opcode)
        if (opcode != harness_.params().extest_op) opcodes_.push_back(opcode);
      opcode_pos_ = harness_.rand_below(static_cast<uint32_t>(opcodes_.size()));
      opcode_stride_ = pick_stride(static_cast<uint32_t>(opcodes_.size()));
    }
    opcode_pos_ = (opcode_pos_ + opcode_stride_) % opcodes_.size();
    return opcodes_[opcode_pos_];
  }

  uint32_t pick_stride(uint32_t count) {
    for (;;) {
      const uint32_t stride = 1 + harness_.rand_below(count - 1);
      uint32_t left = count;
      uint32_t right = stride;
      while (right) {
        const uint32_t rest = left % right;
        left = right;
        right = rest;
      }
      if (left == 1) return stride;
    }
  }

  // Five TMS = 1 clocks: TAP_RESET (TMS) unless already in Test-Logic-Reset.
  void tms_reset() {
    if (harness_.planned_state() != vox::kTestLogicReset) {
      board_.expect(vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTms));
      }
    harness_.tms_reset();
  }

  // trst_n pulse with tck stopped; the record waits for the next tck edge.
  // It is an entry, and gives a record, unless both views of the last rising
  // edge found the TAP in Test-Logic-Reset (spec, Events: the history flops,
  // which trst_n does not touch); the TCK model holds them.
  void trst_pulse() {
    harness_.tap_run();
    const bool was_tripped = harness_.guard_tripped();
    const bool entry = harness_.tck_model().trst_makes_entry();
    harness_.set_trst(true);
    harness_.run_cycles(kTrstCycles);
    harness_.set_trst(false);
    if (entry) board_.expect(vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTrst));
    if (was_tripped) {
      if (!harness_.run_until([this] { return !harness_.guard_tripped(); }, kReleaseWaitCycles))
        harness_.fail("no release after trst_n");
      board_.expect(vox::make_record(vox::kRecRelease, false, 0, 0));
    }
  }

  // EXTEST, tck stopped: a stall trip. The pins were core-owned before, and
  // every config word is decided before EXTEST can lock them out.
  void stall_trip() {
    if (!harness_.run_until([this] { return harness_.cfg_idle(); }, 4000))
      harness_.fail("config words not taken before EXTEST");
    scan_ir(harness_.params().extest_op);
    harness_.tap_run();
    if (!harness_.run_until([this] { return harness_.guard_tripped(); }, kTripWaitCycles)) {
      harness_.fail("no trip %" PRIu64 " cycles into a stall under EXTEST", kTripWaitCycles);
      return;
    }
    board_.expect(vox::make_record(vox::kRecTrip, false, 0, vox::kTripCauseStall));
    ++trips_;
  }

  void release() {
    tms_reset();
    harness_.tap_run();
    if (!harness_.run_until([this] { return !harness_.guard_tripped(); }, kReleaseWaitCycles)) {
      harness_.fail("no release %" PRIu64 " cycles after Test-Logic-Reset", kReleaseWaitCycles);
      return;
    }
    board_.expect(vox::make_record(vox::kRecRelease, false, 0, 0));
    harness_.goto_state(vox::kRunIdle);
  }

  // Config words are decided with cfg_lock = 0: they are sent only while the
  // pins are core-owned and the guard is idle.
  void send(uint32_t word) {
    harness_.cfg_send(word);
    if (auto record = ref_.apply(word, false)) board_.expect(*record);
  }

  void random_cfg_word() {
    switch (harness_.rand_below(5)) {
      case 0: send(vox::cfg_word(vox::kCfgReadBit | vox::kCfgThreshold, 0)); break;
      case 1: send(vox::cfg_word(vox::kCfgReadBit | vox::kCfgSafeOBase, 0)); break;
      case 2: send(vox::cfg_word(0x30 + harness_.rand_below(16), 0)); break;  // bad index
      case 3: send(vox::cfg_word(vox::kCfgDiscard, 0)); break;
      default:
        send(vox::cfg_word(vox::kCfgSafeOBase, harness_.rand32() & 0xFFFFu));
        send(vox::cfg_word(vox::kCfgCommit, 0));
        break;
    }
  }

  // Feeds every delivered record to the scoreboard.
  void absorb() {
    for (uint32_t record : harness_.take_delivered()) {
      ++received_;
      if (guard_log_ && vox::record_source(record) == vox::kSrcGuard) guard_log_->push_back(record);
      const std::string error = board_.receive(record);
      if (!error.empty()) harness_.fail("scoreboard: %s", error.c_str());
    }
  }

  // Sink ready until the event path has been quiet for a while. Dropped
  // records are never delivered, so this does not wait for every expected one.
  void drain() {
    harness_.set_ready(Harness::kReadyAlways);
    if (!harness_.cfg_wait(4000)) harness_.fail("config words not taken within 4000 cycles");
    uint64_t quiet_since = harness_.cycle();
    uint64_t total = harness_.delivered_total();
    const uint64_t limit = harness_.cycle() + 4000;
    while (harness_.cycle() < quiet_since + kQuietCycles && harness_.cycle() < limit) {
      harness_.run_cycles(1);
      if (harness_.delivered_total() != total) {
        total = harness_.delivered_total();
        quiet_since = harness_.cycle();
      }
    }
    if (harness_.cycle() >= limit) harness_.fail("event path not quiet within 4000 cycles");
    absorb();
  }

  // While the sink is not ready no record may be delivered.
  void expect_nothing_delivered(const char* where) {
    const std::vector<uint32_t> records = harness_.take_delivered();
    for (uint32_t record : records)
      harness_.fail("%s: record 0x%08x delivered while m_evt_ready was low", where, record);
  }

  // ------------------------------------------------------------ scenarios
  // Sink held low: far more TCK records than the FIFO and the output
  // register hold, so records drop and the next written one says so.
  void blocked_bursts() {
    for (int burst = 0; burst < kBlockedBursts; ++burst) {
      harness_.set_ready(Harness::kReadyNever);
      for (int scan = 0; scan < kBlockedBurstScans; ++scan) scan_ir(random_core_opcode());
      if (burst % 2) tms_reset();
      harness_.tap_run();
      harness_.run_cycles(20 + harness_.rand_below(60));
      expect_nothing_delivered("blocked burst");
      // A closing record after the sink opens carries lost = 1.
      drain();
      harness_.goto_state(vox::kRunIdle);
      scan_ir(random_core_opcode());
      harness_.tap_run();
      drain();
    }
    if (board_.source(vox::kSrcTck).lost_seen() == 0)
      harness_.fail("no TCK record carried lost = 1 after the blocked bursts");
  }

  // Records of all three sources waiting behind a blocked sink come out in
  // the order the spec fixes: the one already in the output register, guard
  // records oldest first, FIFO records in order, then the config record. The
  // same drain measures records per cycle into an always-ready sink.
  void backlog_priority_and_rate() {
    double worst_rate = 1e9;
    for (int round = 0; round < kBacklogRounds; ++round) {
      drain();
      harness_.goto_state(vox::kRunIdle);
      harness_.tap_run();
      harness_.set_ready(Harness::kReadyNever);
      std::vector<uint32_t> order;
      auto read_word = [this, &order](uint32_t field) {
        const uint32_t word = vox::cfg_word(vox::kCfgReadBit | field, 0);
        harness_.cfg_send(word);
        const auto record = ref_.apply(word, false);
        board_.expect(*record);
        return record->record;
      };
      const uint32_t first_read = read_word(vox::kCfgThreshold);
      harness_.run_cycles(10);
      const uint32_t second_read = read_word(vox::kCfgSafeOeBase);
      const uint32_t op_a = random_core_opcode();
      const uint32_t op_b = random_core_opcode();
      scan_ir(op_a);
      scan_ir(op_b);
      stall_trip();
      release();
      harness_.tap_run();
      harness_.run_cycles(20);
      order = {first_read,
               vox::make_record(vox::kRecTrip, false, 0, vox::kTripCauseStall),
               vox::make_record(vox::kRecRelease, false, 0, 0),
               vox::make_record(vox::kRecUpdateIr, false, 0, op_a),
               vox::make_record(vox::kRecUpdateIr, false, 0, op_b),
               vox::make_record(vox::kRecUpdateIr, false, 0, harness_.params().extest_op),
               vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTms),
               second_read};
      expect_nothing_delivered("backlog");
      harness_.set_ready(Harness::kReadyAlways);
      std::vector<uint32_t> seen;
      uint64_t first_cycle = 0;
      uint64_t last_cycle = 0;
      const uint64_t limit = harness_.cycle() + 100;
      while (seen.size() < order.size() && harness_.cycle() < limit) {
        harness_.run_cycles(1);
        for (uint32_t record : harness_.take_delivered()) {
          if (seen.empty()) first_cycle = harness_.cycle();
          last_cycle = harness_.cycle();
          seen.push_back(record);
          ++received_;
          const std::string error = board_.receive(record);
          if (!error.empty()) harness_.fail("scoreboard: %s", error.c_str());
        }
      }
      if (seen != order) {
        std::string text;
        char item[32];
        for (size_t pos = 0; pos < std::max(seen.size(), order.size()); ++pos) {
          std::snprintf(item, sizeof item, " %08x/%08x", pos < seen.size() ? seen[pos] : 0u,
                        pos < order.size() ? order[pos] : 0u);
          text += item;
        }
        harness_.fail("backlog order (seen/expected):%s", text.c_str());
      }
      if (!seen.empty()) {
        const double rate = static_cast<double>(seen.size()) /
                            static_cast<double>(last_cycle - first_cycle + 1);
        worst_rate = std::min(worst_rate, rate);
      } else {
        worst_rate = 0;
      }
    }
    std::printf("FIGURE evt_records_per_cycle value=%.3f target=1\n", worst_rate);
    if (worst_rate < 1.0) harness_.fail("records per cycle %.3f, target 1", worst_rate);
  }

  // Three trip/release pairs behind a blocked sink overflow the guard's one
  // slot per type; the next guard record carries lost = 1.
  void guard_drops() {
    drain();
    harness_.set_ready(Harness::kReadyNever);
    for (int trip = 0; trip < kGuardDropTrips; ++trip) {
      stall_trip();
      release();
      harness_.tap_run();
    }
    drain();
    stall_trip();
    release();
    harness_.tap_run();
    drain();
    if (board_.source(vox::kSrcGuard).lost_seen() == 0)
      harness_.fail("no guard record carried lost = 1 after %d blocked trips", kGuardDropTrips);
  }

  // A TRIP born in the very cycle that evt_arb takes the older TRIP from its
  // slot goes into the freed slot (spec, Trip and release records). With the
  // sink blocked an UPDATE_IR holds the output register, so the first TRIP
  // and RELEASE wait in their slots; the sink is then ready for exactly the
  // edge at which the second stall trips, found from the stall counter (T at
  // edge S + T - 2, the trip at S + T). The RELEASE after it meets a full
  // slot and is dropped; a third trip reports it.
  void guard_slot_handover() {
    const uint32_t trip = vox::make_record(vox::kRecTrip, false, 0, vox::kTripCauseStall);
    const uint32_t rel = vox::make_record(vox::kRecRelease, false, 0, 0);
    std::vector<uint32_t> guard_records;
    drain();
    guard_log_ = &guard_records;
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    harness_.set_ready(Harness::kReadyNever);
    stall_trip();
    release();
    harness_.tap_run();
    const uint32_t threshold = harness_.cfg_model().active.threshold;
    scan_ir(harness_.params().extest_op);
    harness_.tap_run();
    uint64_t at_threshold = 0;
    uint64_t trip_cycle = 0;
    harness_.set_edge_hook([&] {
      const uint64_t cycle = harness_.cycle();
      if (at_threshold == 0 && harness_.dut_stall_count() == threshold) {
        at_threshold = cycle;
        harness_.set_ready(Harness::kReadyAlways);
      } else if (at_threshold != 0 && cycle == at_threshold + 1) {
        harness_.set_ready(Harness::kReadyNever);
      }
      if (trip_cycle == 0 && harness_.guard_tripped()) trip_cycle = cycle;
    });
    const bool tripped =
        harness_.run_until([this] { return harness_.guard_tripped(); }, kTripWaitCycles);
    harness_.run_cycles(2);
    harness_.set_edge_hook(nullptr);
    if (!tripped) {
      harness_.fail("handover: no trip %" PRIu64 " cycles into a stall", kTripWaitCycles);
    } else {
      board_.expect(trip);
      ++trips_;
    }
    if (at_threshold == 0 || trip_cycle != at_threshold + 2)
      harness_.fail("handover: the trip came at cycle %" PRIu64 ", not two edges after the "
                    "counter reached the threshold (cycle %" PRIu64 ")",
                    trip_cycle, at_threshold);
    release();
    harness_.tap_run();
    drain();
    stall_trip();
    release();
    harness_.tap_run();
    drain();
    guard_log_ = nullptr;
    const std::vector<uint32_t> expected = {trip, rel, trip, trip | vox::kLostBit, rel};
    if (guard_records != expected) {
      std::string text;
      char item[16];
      for (uint32_t record : guard_records) {
        std::snprintf(item, sizeof item, " %08x", record);
        text += item;
      }
      text += " / expected";
      for (uint32_t record : expected) {
        std::snprintf(item, sizeof item, " %08x", record);
        text += item;
      }
      harness_.fail("handover: guard records%s", text.c_str());
    }
  }

  // Sink ready toggled at random; TCK bursts, resets, trips and config words
  // interleaved.
  void stutter_mix() {
    static const double kReadyChances[] = {0.1, 0.3, 0.6, 0.9};
    for (int round = 0; round < kStutterRounds; ++round) {
      harness_.set_ready(Harness::kReadyRandom, kReadyChances[harness_.rand_below(4)]);
      const int scans = 1 + static_cast<int>(harness_.rand_below(10));
      for (int scan = 0; scan < scans; ++scan) {
        scan_ir(random_core_opcode());
        if (harness_.chance(0.1)) tms_reset();
        if (harness_.chance(0.2)) random_cfg_word();
      }
      harness_.tap_run();
      if (harness_.chance(0.3)) {
        stall_trip();
        if (harness_.chance(0.5)) {
          release();
        } else {
          trst_pulse();
          harness_.goto_state(vox::kRunIdle);
        }
        harness_.tap_run();
      }
      if (harness_.chance(0.15)) {
        trst_pulse();
        harness_.goto_state(vox::kRunIdle);
        harness_.tap_run();
      }
      for (int word = static_cast<int>(harness_.rand_below(3)); word > 0; --word)
        random_cfg_word();
      harness_.run_cycles(harness_.rand_below(80));
      absorb();
    }
    drain();
  }

  // One more record of each source, so that any drop at the end of a
  // scenario is reported by a later record.
  void close_sources() {
    drain();
    harness_.goto_state(vox::kRunIdle);
    scan_ir(random_core_opcode());
    harness_.tap_run();
    stall_trip();
    release();
    harness_.tap_run();
    send(vox::cfg_word(vox::kCfgReadBit | vox::kCfgThreshold, 0));
    drain();
  }

  void final_checks() {
    static const char* const kNames[] = {"TCK", "guard", "config"};
    uint64_t dropped[3] = {0, 0, 0};
    for (int source = vox::kSrcTck; source <= vox::kSrcCfg; ++source) {
      const vox::LostRuleSequence& checker =
          board_.source(static_cast<vox::RecordSource>(source));
      if (!checker.complete())
        harness_.fail("%zu %s records never delivered and never reported lost", checker.pending(),
                      kNames[source]);
      dropped[source] = checker.expected() - checker.received();
      harness_.note("%s records: expected %" PRIu64 ", received %" PRIu64 ", carried lost %" PRIu64
                    ", dropped %" PRIu64,
                    kNames[source], checker.expected(), checker.received(), checker.lost_seen(),
                    dropped[source]);
    }
    if (dropped[vox::kSrcTck] == 0) harness_.fail("no TCK record was dropped");
    if (dropped[vox::kSrcGuard] == 0) harness_.fail("no guard record was dropped");
    if (dropped[vox::kSrcCfg] != 0) harness_.fail("config records were dropped");
    if (trips_ < kGuardDropTrips + kBacklogRounds) harness_.fail("only %d trips", trips_);
  }

  // One trst_n assertion is one Test-Logic-Reset entry, reported by one
  // TAP_RESET record with cause trst_n, also when tck keeps running while
  // trst_n is low (spec, Events: the history flop sees Test-Logic-Reset from
  // the first edge on, and the TMS = 1 clocks after the release stay in it).
  void trst_with_tck_running() {
    drain();
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    harness_.take_delivered();
    for (int bit = 0; bit < 12; ++bit) harness_.queue_bit(true, false);
    harness_.run_cycles(6);
    harness_.set_trst(true);
    int rises_low = 0;
    uint64_t last_rise = harness_.last_tck_rise();
    for (int cycle = 0; cycle < 14; ++cycle) {
      harness_.run_cycles(1);
      if (harness_.last_tck_rise() != last_rise) {
        last_rise = harness_.last_tck_rise();
        ++rises_low;
      }
    }
    harness_.set_trst(false);
    harness_.tap_run();
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    harness_.run_cycles(kQuietCycles);
    int trst_records = 0;
    for (uint32_t record : harness_.take_delivered()) {
      if (record == vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTrst))
        ++trst_records;
      else
        harness_.fail("trst_n with tck running: unexpected record 0x%08x", record);
    }
    if (rises_low < 2)
      harness_.fail("trst_n with tck running: only %d tck rising edges while low", rises_low);
    if (trst_records != 1)
      harness_.fail("one trst_n assertion with %d tck rising edges while low gave %d TAP_RESET "
                    "(trst_n) records, expected 1",
                    rises_low, trst_records);
  }

  // The records delivered since the last take, against the list the
  // specification gives for the case.
  void expect_records(const char* what, const std::vector<uint32_t>& expected) {
    const std::vector<uint32_t> seen = harness_.take_delivered();
    if (seen == expected) return;
    std::string text;
    char item[16];
    for (uint32_t record : seen) {
      std::snprintf(item, sizeof item, " %08x", record);
      text += item;
    }
    text += " / expected";
    for (uint32_t record : expected) {
      std::snprintf(item, sizeof item, " %08x", record);
      text += item;
    }
    harness_.fail("%s: records%s", what, text.c_str());
  }

  void quiet_tap(int tms_ones) {
    for (int bit = 0; bit < tms_ones; ++bit) harness_.queue_bit(true, false);
    harness_.tap_run();
    harness_.run_cycles(kQuietCycles);
  }

  void trst_stopped() {
    harness_.set_trst(true);
    harness_.run_cycles(kTrstCycles);
    harness_.set_trst(false);
    harness_.run_cycles(kQuietCycles);
  }

  // Test-Logic-Reset entries and their TAP_RESET records (spec, Events): a
  // record at the first rising edge that sees Test-Logic-Reset after one that
  // did not, one per entry, its cause trst_n when trst_n was low since the
  // previous rising edge, else TMS.
  void tlr_entry_rules() {
    const uint32_t by_trst = vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTrst);
    const uint32_t by_tms = vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTms);
    drain();
    harness_.set_tck_cycles(8);
    harness_.goto_state(vox::kRunIdle);
    harness_.queue_bit(false, false);
    quiet_tap(0);
    harness_.take_delivered();

    // From Run-Test/Idle, where the last edge was too, with tck stopped:
    // nothing until tck runs, then one record with cause trst_n.
    trst_stopped();
    expect_records("trst_n with tck stopped, before the next edge", {});
    quiet_tap(1);
    expect_records("trst_n with tck stopped, at the next edge", {by_trst});

    // Already in Test-Logic-Reset, as the last edge saw it: no entry.
    trst_stopped();
    quiet_tap(2);
    expect_records("trst_n in Test-Logic-Reset", {});

    // Entered by TMS at the last edge, then trst_n before the next one: one
    // record, and trst_n was low since the previous edge, so that is its cause.
    harness_.goto_state(vox::kRunIdle);
    quiet_tap(3);
    expect_records("TMS entry, before the edge that sees it", {});
    trst_stopped();
    quiet_tap(1);
    expect_records("TMS entry, then trst_n before the next edge", {by_trst});

    // Entered by TMS alone.
    harness_.goto_state(vox::kRunIdle);
    quiet_tap(4);
    expect_records("TMS entry", {by_tms});

    // trst_n one tck cycle after leaving Test-Logic-Reset: the previous rising
    // edge sampled Test-Logic-Reset but left the TAP in Run-Test/Idle, so this
    // is an entry.
    harness_.goto_state(vox::kRunIdle);
    quiet_tap(0);
    trst_stopped();
    quiet_tap(2);
    expect_records("trst_n one tck cycle after leaving Test-Logic-Reset", {by_trst});

    // trst_n again in the tck cycle right after the first edge that follows
    // a trst_n assertion: that edge had trst_n high and left the TAP in
    // Run-Test/Idle, so this is a second entry and a second record; the same
    // with one Run-Test/Idle edge more.
    harness_.goto_state(vox::kRunIdle);
    harness_.queue_bit(false, false);
    quiet_tap(0);
    trst_stopped();
    harness_.queue_bit(false, false);
    quiet_tap(0);
    trst_stopped();
    quiet_tap(1);
    expect_records("trst_n again one edge after a trst_n entry", {by_trst, by_trst});
    harness_.goto_state(vox::kRunIdle);
    harness_.queue_bit(false, false);
    quiet_tap(0);
    trst_stopped();
    harness_.queue_bit(false, false);
    harness_.queue_bit(false, false);
    quiet_tap(0);
    trst_stopped();
    quiet_tap(1);
    expect_records("trst_n again two edges after a trst_n entry", {by_trst, by_trst});

    // trst_n held low across many tck edges: one record, written at the first
    // of them, so it is delivered while trst_n is still low.
    harness_.goto_state(vox::kRunIdle);
    harness_.queue_bit(false, false);
    quiet_tap(0);
    for (int bit = 0; bit < 20; ++bit) harness_.queue_bit(false, false);
    harness_.run_cycles(12);
    harness_.set_trst(true);
    harness_.run_cycles(80);
    expect_records("trst_n held low with tck running, before release", {by_trst});
    harness_.set_trst(false);
    harness_.tap_run();
    harness_.run_cycles(kQuietCycles);
    expect_records("trst_n held low with tck running, after release", {});
    // The bits clocked after the release took the TAP to Run-Test/Idle.
    if (harness_.tck_model().state != vox::kRunIdle)
      harness_.fail("TAP in %s after the bits that followed trst_n",
                    vox::tap_state_name(harness_.tck_model().state));
    harness_.tms_reset();
    harness_.goto_state(vox::kRunIdle);
    quiet_tap(0);
    expect_records("TMS reset after trst_n", {by_tms});
    if (!harness_.drain()) harness_.fail("event path not quiet after the entry cases");
  }

  // tck rising edges since the given count, and tck low and stopped.
  bool tck_low_after(uint64_t rises_before, uint64_t rises) const {
    return harness_.tck_model().rises == rises_before + rises && !harness_.tck_level() &&
           !harness_.tck_running();
  }

  // The TAP, the IR latch and the pins as the model has them after trst_n:
  // Test-Logic-Reset, IDCODE, pins with the core.
  void expect_reset_state(const char* what) {
    const vox::TckModel& model = harness_.tck_model();
    if (model.state != vox::kTestLogicReset || model.ir_value != harness_.params().idcode_op)
      harness_.fail("%s: the model has %s and IR 0x%x, not Test-Logic-Reset and IDCODE", what,
                    vox::tap_state_name(model.state), model.ir_value);
    if (harness_.dut_tap_state() != model.state)
      harness_.fail("%s: TAP in %s, model %s", what, vox::tap_state_name(harness_.dut_tap_state()),
                    vox::tap_state_name(model.state));
    if (harness_.dut_ir_value() != model.ir_value)
      harness_.fail("%s: IR latch 0x%x, model 0x%x", what, harness_.dut_ir_value(), model.ir_value);
    if (harness_.pad_o() != harness_.core_o() || harness_.pad_oe() != harness_.core_oe())
      harness_.fail("%s: pins not with the core", what);
  }

  // A trst_n entry in the tck cycle right after the first rising edge at
  // which trst_n is high again (spec, Events): that edge sampled trst_n high
  // and left the TAP in Run-Test/Idle, so the second assertion is an entry
  // like any other, recorded with cause trst_n at the next rising edge, and
  // the next TCK record carries lost = 0. Legal input throughout: tms and
  // trst_n change only with tck low after a falling edge, and trst_n is
  // released with tms = 1 (Integration requirements).
  void trst_entry_after_release() {
    const uint32_t by_trst = vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTrst);
    const uint32_t bypass = harness_.params().bypass_op();
    static_assert(vox::kResetCauseTrst == 2, "TAP_RESET cause trst_n is 2 (spec, Events)");
    drain();
    harness_.set_tck_cycles(kFastTckCycles);
    harness_.goto_state(vox::kRunIdle);
    harness_.queue_bit(false, false);  // an edge sees Run-Test/Idle
    quiet_tap(0);
    harness_.take_delivered();

    // 1. trst_n low for kTrstCycles clk_sys cycles; rising edge r0 with
    // tms = 1 and its falling edge come in them; released with tck low.
    uint64_t rises = harness_.tck_model().rises;
    harness_.set_trst(true);
    harness_.queue_bit(true, false);
    harness_.run_cycles(kTrstCycles);
    if (!tck_low_after(rises, 1))
      harness_.fail("trst_n entry after release: r0 and its falling edge not within trst_n low");
    harness_.set_trst(false);
    // 2. tms = 0; r1, the first rising edge with trst_n high, to Run-Test/Idle.
    rises = harness_.tck_model().rises;
    harness_.queue_bit(false, false);
    harness_.tap_run();
    if (!tck_low_after(rises, 1) || harness_.tck_model().state != vox::kRunIdle ||
        harness_.dut_tap_state() != vox::kRunIdle)
      harness_.fail("trst_n entry after release: not in Run-Test/Idle after r1 (TAP %s, model %s)",
                    vox::tap_state_name(harness_.dut_tap_state()),
                    vox::tap_state_name(harness_.tck_model().state));
    harness_.run_cycles(kQuietCycles);
    expect_records("trst_n entry after release: r0", {by_trst});

    // 3. Before the next rising edge: tms = 1 (r2's bit, held back), trst_n
    // low for kTrstCycles cycles and released. The model must see an entry.
    if (!harness_.tck_model().trst_makes_entry())
      harness_.fail("trst_n entry after release: the model sees no entry");
    rises = harness_.tck_model().rises;
    harness_.resume_tck_at(harness_.now() + (kTrstCycles + kQuietCycles) * harness_.clk_period());
    harness_.queue_bit(true, false);
    harness_.set_trst(true);
    harness_.run_cycles(kTrstCycles);
    expect_reset_state("trst_n entry after release, trst_n low");
    harness_.set_trst(false);
    expect_reset_state("trst_n entry after release, trst_n released");
    if (harness_.tck_model().rises != rises || harness_.tck_level())
      harness_.fail("trst_n entry after release: a tck edge before the release");
    harness_.run_cycles(kQuietCycles / 2);
    expect_records("trst_n entry after release: before r2", {});

    // 4. r2 (tms = 1) records the entry; r3 (tms = 0) to Run-Test/Idle.
    harness_.queue_bit(false, false);
    harness_.tap_run();
    if (!tck_low_after(rises, 2))
      harness_.fail("trst_n entry after release: %" PRIu64 " rising edges for r2 and r3",
                    harness_.tck_model().rises - rises);
    harness_.run_cycles(kQuietCycles);
    const std::vector<uint32_t> at_r2 = harness_.take_delivered();
    if (at_r2.size() != 1 || vox::record_type(at_r2[0]) != vox::kRecTapReset ||
        vox::record_lost(at_r2[0]) || vox::record_value(at_r2[0]) != vox::kResetCauseTrst)
      harness_.fail("trst_n entry after release: %zu records at r2 (first 0x%08x), expected one "
                    "TAP_RESET with lost = 0 and cause %u (trst_n)",
                    at_r2.size(), at_r2.empty() ? 0u : at_r2[0],
                    static_cast<unsigned>(vox::kResetCauseTrst));

    // Then an IR scan of BYPASS: its UPDATE_IR follows with lost = 0.
    harness_.ir_scan(bypass, vox::kRunIdle);
    quiet_tap(0);
    expect_records("trst_n entry after release: BYPASS scan",
                   {vox::make_record(vox::kRecUpdateIr, false, 0, bypass)});
    if (!harness_.drain()) harness_.fail("event path not quiet after the trst_n release case");
  }

  Harness harness_;
  CfgModel ref_;
  // Expected records built from the stimulus alone, checked under the lost
  // rule by the model's scoreboard (the harness keeps its own, built from the
  // reference model).
  Scoreboard board_;
  // Where absorb() also collects guard records, when set.
  std::vector<uint32_t>* guard_log_ = nullptr;
  std::vector<uint32_t> opcodes_;
  size_t opcode_pos_ = 0;
  uint32_t opcode_stride_ = 1;
  uint64_t received_ = 0;
  int trips_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  EventsTest test(argc, argv);
  test.run();
  return 1;  // finish() exits
}
