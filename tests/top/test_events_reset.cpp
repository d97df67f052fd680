// Top-level test of vox_scan's lost rule across rst_sys (the specification,
// Events and Resets): after an rst_sys taken with tck stopped, the event
// FIFO's write side stays in reset until the second tck rising edge once tck
// resumes. A TCK event at those edges (an UPDATE_IR leaving Update-IR after an
// EXTEST load or another IR scan, a Test-Logic-Reset entry by TMS) is
// refused, and the next TCK record carries lost = 1, also when that record is
// a later trst_n entry; an event at the third edge is written, and a reset
// with no event in the window leaves lost at 0. A tck edge in that reset that
// sees trst_n asserted since the previous edge resets the whole event path:
// the entry trst_n made is not reported, nor is an earlier refusal in the
// same reset. The harness's model scoreboard checks the same records
// independently.
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;

constexpr double kTckCycles = 8.0;
// rst_sys is held for at least 4 clk_sys cycles (Integration requirements).
constexpr uint64_t kRstCycles = 8;
constexpr uint64_t kTrstCycles = 6;
// clk_sys cycles with tck stopped before and after each step of a case.
constexpr uint64_t kGapCycles = 20;
constexpr uint64_t kQuietCycles = 40;

class EventsResetTest {
 public:
  EventsResetTest(int argc, char** argv) : harness_(argc, argv) {}

  void run() {
    harness_.start();
    harness_.set_tck_cycles(kTckCycles);
    harness_.set_ready(Harness::kReadyAlways);
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    if (!harness_.drain()) harness_.fail("event path not quiet after power-up");
    harness_.take_delivered();

    const uint32_t extest = harness_.params().extest_op;
    const uint32_t by_trst = vox::make_record(vox::kRecTapReset, false, 0, vox::kResetCauseTrst);
    // Case: no TCK event in the write-side reset; the next record is clean.
    reset_tck_stopped(vox::kRunIdle);
    resume({false, false});
    closing_scan("no event in the write-side reset", 0, {}, false);

    // EXTEST loaded and tck stopped in Update-IR: the edge that leaves it,
    // the first after the reset, is refused.
    harness_.ir_scan(extest, vox::kUpdateIr);
    reset_tck_stopped(vox::kUpdateIr);
    resume({false});
    closing_scan("EXTEST load at the first edge of the write-side reset", 1, {}, true);

    // Another IR scan stopped in Exit1-IR: Update-IR is left at the second
    // edge, still in the write-side reset.
    harness_.ir_scan(next_opcode(), vox::kExit1Ir);
    reset_tck_stopped(vox::kExit1Ir);
    resume({true, false});
    closing_scan("UPDATE_IR at the second edge of the write-side reset", 1, {}, true);

    // Stopped in Pause-IR: Update-IR is left at the third edge, which the
    // write side takes.
    const uint32_t third = next_opcode();
    harness_.ir_scan(third, vox::kPauseIr);
    reset_tck_stopped(vox::kPauseIr);
    resume({true, true, false});
    closing_scan("UPDATE_IR at the third edge, after the write-side reset", 0, {upd(third)}, false);

    // Entry by TMS: stopped in Select-IR, the first edge (TMS = 1) enters
    // Test-Logic-Reset and the second records it, still in the reset.
    harness_.goto_state(vox::kSelectIr);
    reset_tck_stopped(vox::kSelectIr);
    resume({true, true});
    closing_scan("TMS entry recorded at the second edge of the write-side reset", 1, {}, true);

    // EXTEST refused at the first edge; the write side leaves reset, then a
    // trst_n entry is the next TCK record and carries the report.
    harness_.goto_state(vox::kRunIdle);
    harness_.ir_scan(extest, vox::kUpdateIr);
    reset_tck_stopped(vox::kUpdateIr);
    resume({false, false, false});
    trst_pulse();
    harness_.run_cycles(kGapCycles);
    resume({true});
    closing_scan("EXTEST refused, then a trst_n entry after the write-side reset", 1,
                 {by_trst | vox::kLostBit}, false);

    // trst_n pulse while rst_sys is high, tck stopped in Run-Test/Idle: the
    // entry is recorded at the next edge, the first of the write-side reset,
    // which sees trst_n: both resets together, nothing is reported.
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    harness_.run_cycles(kGapCycles);
    begin_case();
    harness_.set_rst_sys(true);
    harness_.run_cycles(kRstCycles / 2);
    trst_pulse();
    harness_.run_cycles(kRstCycles / 2);
    harness_.set_rst_sys(false);
    harness_.run_cycles(kGapCycles);
    resume({true});
    closing_scan("trst_n entry during rst_sys", 0, {}, false);

    // trst_n pulse after rst_sys is released, with tck still stopped, so the
    // write side is still in reset: the same.
    harness_.goto_state(vox::kRunIdle);
    harness_.tap_run();
    reset_tck_stopped(vox::kRunIdle);
    trst_pulse();
    harness_.run_cycles(kGapCycles);
    resume({true, true});
    closing_scan("trst_n entry after rst_sys, tck still stopped", 0, {}, false);

    // EXTEST refused at the first edge, then trst_n before the second edge,
    // still in the write-side reset: that edge clears the report.
    harness_.goto_state(vox::kRunIdle);
    harness_.ir_scan(extest, vox::kUpdateIr);
    reset_tck_stopped(vox::kUpdateIr);
    resume({false});
    trst_pulse();
    harness_.run_cycles(kGapCycles);
    resume({true, true});
    closing_scan("EXTEST refused, then trst_n within the same write-side reset", 1, {}, false);

    // The sink blocked across the reset and the first records: the lost
    // flag waits in the FIFO word like any other.
    harness_.set_ready(Harness::kReadyNever);
    harness_.goto_state(vox::kRunIdle);
    harness_.ir_scan(extest, vox::kUpdateIr);
    reset_tck_stopped(vox::kUpdateIr);
    resume({false});
    harness_.set_ready(Harness::kReadyAlways);
    closing_scan("EXTEST load at the first edge, sink blocked", 1, {}, true);

    std::printf("FIGURE tck_drops_in_wr_reset_reported value=%d/%d target=all\n", reported_,
                report_cases_);
    if (reported_ != report_cases_ || report_cases_ == 0)
      harness_.fail("%d of %d cases reported their refused TCK events by lost = 1", reported_,
                    report_cases_);
    if (!harness_.drain()) harness_.fail("event path not quiet at the end");
    harness_.finish("top-events-reset");
  }

 private:
  uint32_t ir_mask() const { return harness_.params().bypass_op(); }

  uint32_t upd(uint32_t opcode, bool lost = false) const {
    return vox::make_record(vox::kRecUpdateIr, lost, 0, opcode & ir_mask());
  }

  // Opcodes other than EXTEST, each different from the last.
  uint32_t next_opcode() {
    uint32_t opcode;
    do {
      opcode = harness_.rand_below(ir_mask() + 1);
    } while (opcode == harness_.params().extest_op || opcode == last_opcode_);
    last_opcode_ = opcode;
    return opcode;
  }

  void begin_case() {
    harness_.take_delivered();
    refused_before_ = harness_.tck_refused();
  }

  // tck stopped in the given state, then an rst_sys pulse; tck stays
  // stopped after the release, so the write side stays in reset.
  void reset_tck_stopped(vox::TapState state) {
    harness_.tap_run();
    if (harness_.tck_model().state != state)
      harness_.fail("case set-up: TAP in %s, expected %s",
                    vox::tap_state_name(harness_.tck_model().state), vox::tap_state_name(state));
    harness_.run_cycles(kGapCycles);
    begin_case();
    harness_.set_rst_sys(true);
    harness_.run_cycles(kRstCycles);
    harness_.set_rst_sys(false);
    harness_.run_cycles(kGapCycles);
  }

  void trst_pulse() {
    harness_.set_trst(true);
    harness_.run_cycles(kTrstCycles);
    harness_.set_trst(false);
  }

  // tck resumes with these TMS values, the edges of the write-side reset
  // and the ones after it.
  void resume(const std::vector<bool>& tms_bits) {
    for (bool tms : tms_bits) harness_.queue_bit(tms, false);
    harness_.tap_run();
    harness_.run_cycles(kGapCycles);
  }

  // One more IR scan, well after the write-side reset, and the TCK records
  // since the case began: first, then the scan's UPDATE_IR with lost as
  // given. refused is the number of TCK events the case makes in the
  // write-side reset that are refused (and not exempt by trst_n); the
  // harness's model must count the same.
  void closing_scan(const char* what, uint64_t refused, const std::vector<uint32_t>& first,
                    bool lost) {
    const uint32_t opcode = next_opcode();
    harness_.goto_state(vox::kRunIdle);
    harness_.ir_scan(opcode, vox::kRunIdle);
    harness_.tap_run();
    harness_.run_cycles(kQuietCycles);
    if (!harness_.drain()) harness_.fail("%s: event path not quiet", what);
    std::vector<uint32_t> expected = first;
    expected.push_back(upd(opcode, lost));
    std::vector<uint32_t> seen;
    for (uint32_t record : harness_.take_delivered())
      if (vox::record_source(record) == vox::kSrcTck) seen.push_back(record);
    const uint64_t model_refused = harness_.tck_refused() - refused_before_;
    bool reports = false;
    for (uint32_t record : expected) reports = reports || (record & vox::kLostBit) != 0;
    if (reports) ++report_cases_;
    if (reports && seen == expected) ++reported_;
    if (model_refused != refused)
      harness_.fail("%s: the model refused %" PRIu64 " TCK records, the case makes %" PRIu64, what,
                    model_refused, refused);
    if (seen != expected) {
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
      harness_.fail("%s: TCK records%s", what, text.c_str());
    } else {
      harness_.note("%s: TCK records as expected", what);
    }
  }

  Harness harness_;
  uint32_t last_opcode_ = 0;
  uint64_t refused_before_ = 0;
  int report_cases_ = 0;
  int reported_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  EventsResetTest test(argc, argv);
  test.run();
  return 1;  // finish() exits
}
