// Standard TAP behaviour (spec: TAP controller, Instructions, Boundary-scan
// register): all 16 states and 32 transitions, Capture-IR and its guard bit,
// Test-Logic-Reset by trst_n and by five TMS = 1 clocks, every opcode, and
// the BSR under SAMPLE/PRELOAD and EXTEST. Expected values are the spec's; the
// harness also checks every TDO bit, the IR, the state and the pins.
#include <cstdio>
#include <queue>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;
using vox::TapState;

constexpr uint32_t kCaptureIrFixed = 0x1;   // bits [1:0] = 01, status bit 2 clear
constexpr uint32_t kCaptureIrStatus = 0x4;  // bit 2: guard tripped
constexpr int kTrstHoldCycles = 8;
constexpr uint32_t kTripThreshold = 64;
constexpr int kBsrRounds = 6;
constexpr int kExtraBits = 8;

std::vector<uint8_t> random_bits(Harness& h, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = h.rand_below(2);
  return bits;
}

// A TMS walk that takes every one of the 32 transitions: take an unused
// transition of the current state if there is one, else go the shortest way
// to the nearest state that has one.
std::vector<bool> transition_walk(TapState start) {
  bool used[16][2] = {};
  int remaining = 32;
  std::vector<bool> walk;
  TapState state = start;
  while (remaining > 0) {
    int tms = -1;
    for (int bit = 0; bit < 2 && tms < 0; ++bit)
      if (!used[state][bit]) tms = bit;
    if (tms < 0) {
      int prev[16], via[16];
      bool seen[16] = {};
      std::queue<int> frontier;
      frontier.push(state);
      seen[state] = true;
      int goal = -1;
      while (!frontier.empty() && goal < 0) {
        const int current = frontier.front();
        frontier.pop();
        for (int bit = 0; bit < 2; ++bit) {
          const int next = vox::tap_next(static_cast<TapState>(current), bit != 0);
          if (seen[next]) continue;
          seen[next] = true;
          prev[next] = current;
          via[next] = bit;
          if (!used[next][0] || !used[next][1]) {
            goal = next;
            break;
          }
          frontier.push(next);
        }
      }
      std::vector<bool> path;
      for (int node = goal; node != state; node = prev[node]) path.push_back(via[node] != 0);
      for (auto it = path.rbegin(); it != path.rend(); ++it) {
        walk.push_back(*it);
        state = vox::tap_next(state, *it);
      }
      continue;
    }
    used[state][tms] = true;
    --remaining;
    walk.push_back(tms != 0);
    state = vox::tap_next(state, tms != 0);
  }
  return walk;
}

uint32_t word_of(const std::vector<uint8_t>& bits, size_t first, size_t count) {
  uint32_t word = 0;
  for (size_t idx = 0; idx < count; ++idx)
    if (bits[first + idx]) word |= 1u << idx;
  return word;
}

// Pads under EXTEST after Update-DR of pattern: output cell 3p, control 3p+1.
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

// Captured BSR under SAMPLE or EXTEST with the inputs held: output cells
// core_o, control cells core_oe, input cells pad_i.
std::vector<uint8_t> expected_capture(Harness& h) {
  const int n_bidir = h.params().n_bidir;
  std::vector<uint8_t> cells(3 * n_bidir + h.params().n_in);
  for (int pin = 0; pin < n_bidir; ++pin) {
    cells[3 * pin] = (h.core_o() >> pin) & 1u;
    cells[3 * pin + 1] = (h.core_oe() >> pin) & 1u;
    cells[3 * pin + 2] = (h.pad_i() >> pin) & 1u;
  }
  for (int in = 0; in < h.params().n_in; ++in)
    cells[3 * n_bidir + in] = (h.pad_i() >> (n_bidir + in)) & 1u;
  return cells;
}

uint32_t read_idcode(Harness& h) {
  const size_t first = h.dr_scan(std::vector<uint8_t>(32, 0), vox::kRunIdle);
  h.tap_run();
  return h.tdo_word(first, 32);
}

// Loads the update latches with all ones under EXTEST, so that a later clear
// shows.
void load_latches_ones(Harness& h) {
  const int cells = 3 * h.params().n_bidir + h.params().n_in;
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  const std::vector<uint8_t> ones(cells, 1);
  h.dr_scan(ones, vox::kRunIdle);
  h.tap_run();
  expect_update_pins(h, ones, "latches loaded");
}

// After a Test-Logic-Reset: IDCODE selected and read, then EXTEST without an
// Update-DR shows the cleared latches (control cells disabled).
void check_after_reset(Harness& h, const char* what) {
  if (h.dut_tap_state() != vox::kTestLogicReset) h.fail("%s: TAP not in Test-Logic-Reset", what);
  if (h.dut_ir_value() != h.params().idcode_op)
    h.fail("%s: IR latch %02x, IDCODE is %02x", what, h.dut_ir_value(), h.params().idcode_op);
  const uint32_t idcode = read_idcode(h);
  if (idcode != h.params().idcode) h.fail("%s: IDCODE read %08x, expected %08x", what, idcode, h.params().idcode);
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.tap_run();
  if (h.pad_oe() != 0 || h.pad_o() != 0)
    h.fail("%s: EXTEST without Update-DR drives pads %04x/%04x, latches should be clear", what,
           h.pad_o(), h.pad_oe());
  h.tms_reset(5);
  h.tap_run();
}

}  // namespace

int main(int argc, char** argv) {
  Harness h(argc, argv);
  h.start();
  // Random back-pressure on m_evt; drain() makes the sink ready.
  h.set_ready(Harness::kReadyRandom, 0.6);
  const int cells = 3 * h.params().n_bidir + h.params().n_in;
  h.set_tck_cycles(8, 2);

  // ---- all states and transitions; the harness compares the state register
  // with the model at every rising edge.
  bool visited[16] = {};
  h.set_edge_hook([&] {
    visited[h.dut_tap_state()] = true;
    if (h.dut_tap_state() != h.tck_model().state) h.fail("TAP state differs from the model");
  });
  const std::vector<bool> walk = transition_walk(h.planned_state());
  for (bool tms : walk) h.queue_bit(tms, h.rand_below(2));
  h.tap_run();
  for (int bit = 0; bit < 400; ++bit) h.queue_bit(h.chance(0.4), h.rand_below(2));
  h.tap_run();
  h.set_edge_hook(nullptr);
  int states = 0;
  for (bool seen : visited) states += seen;
  h.figure("tap_states_reached", states, "16", states == 16);
  h.note("transition walk of %zu TMS bits covers all 32 transitions", walk.size());

  // ---- five TMS = 1 clocks from every state reach Test-Logic-Reset.
  int tms_resets = 0;
  for (int target = 0; target < 16; ++target) {
    h.tms_reset(5);
    h.goto_state(vox::kRunIdle);
    h.goto_state(static_cast<TapState>(target));
    h.tms_reset(5);
    h.tap_run();
    if (h.dut_tap_state() == vox::kTestLogicReset) {
      ++tms_resets;
    } else {
      h.fail("five TMS = 1 clocks from %s end in %s", vox::tap_state_name(static_cast<TapState>(target)),
             vox::tap_state_name(h.dut_tap_state()));
    }
  }
  h.figure("tms_reset_from_states", tms_resets, "16", tms_resets == 16);

  // ---- trst_n, with tck stopped high and low in a scan, and TMS reset: TLR,
  // IDCODE selected, control cells disabled.
  for (int high = 0; high < 2; ++high) {
    load_latches_ones(h);
    h.set_stop_high(high != 0);
    h.dr_scan(random_bits(h, 20), vox::kPauseDr);
    h.tap_run();
    h.set_trst(true);
    h.run_cycles(kTrstHoldCycles);
    if (h.pad_o() != h.core_o() || h.pad_oe() != h.core_oe()) h.fail("trst_n: pads not back with the core");
    if (h.tdo_oe()) h.fail("trst_n: tdo_oe high");
    h.set_trst(false);
    h.run_cycles(kTrstHoldCycles);
    check_after_reset(h, high ? "trst_n, tck stopped high" : "trst_n, tck stopped low");
  }
  load_latches_ones(h);
  // Stopped low: the IR latch loads IDCODE on the falling edge in
  // Test-Logic-Reset.
  h.set_stop_high(false);
  h.goto_state(vox::kShiftIr);
  h.tms_reset(5);
  h.tap_run();
  check_after_reset(h, "five TMS = 1 clocks");

  // ---- every opcode; unknown ones act as BYPASS. Inputs are held so that
  // the capture values are known here.
  h.set_random_inputs(false);
  int opcodes_ok = 0;
  for (uint32_t op = 0; op < (1u << h.params().ir_len); ++op) {
    const int errors_before = h.errors();
    h.take_delivered();
    const size_t ir_first = h.ir_scan(op, vox::kRunIdle);
    h.tap_run();
    const uint32_t ir_capture = h.tdo_word(ir_first, h.params().ir_len);
    if (ir_capture != kCaptureIrFixed)
      h.fail("opcode %02x: Capture-IR shifted out %02x, expected %02x", op, ir_capture, kCaptureIrFixed);
    if (h.dut_ir_value() != op) h.fail("opcode %02x: IR latch %02x", op, h.dut_ir_value());
    const std::vector<uint8_t> capture = expected_capture(h);
    const std::vector<uint8_t> pattern = random_bits(h, cells + kExtraBits);
    const size_t dr_first = h.dr_scan(pattern, vox::kRunIdle);
    h.tap_run();
    const std::vector<uint8_t> out = h.tdo_bits(dr_first, pattern.size());
    if (op == h.params().idcode_op) {
      if (word_of(out, 0, 32) != h.params().idcode)
        h.fail("IDCODE: shifted out %08x", word_of(out, 0, 32));
      for (size_t bit = 32; bit < out.size(); ++bit)
        if (out[bit] != pattern[bit - 32]) h.fail("IDCODE: TDI bit %zu not 32 bits later at TDO", bit - 32);
    } else if (op == h.params().sample_op || op == h.params().extest_op) {
      for (int cell = 0; cell < cells; ++cell)
        if (out[cell] != capture[cell])
          h.fail("opcode %02x: BSR cell %d captured %d, expected %d", op, cell, out[cell], capture[cell]);
      for (size_t bit = cells; bit < out.size(); ++bit)
        if (out[bit] != pattern[bit - cells]) h.fail("opcode %02x: BSR length is not %d", op, cells);
      // After cells + extra shifts, cell k holds pattern bit k + extra.
      if (op == h.params().extest_op)
        expect_update_pins(h, std::vector<uint8_t>(pattern.begin() + kExtraBits, pattern.end()),
                           "EXTEST update");
    } else {
      if (out[0] != 0) h.fail("opcode %02x: BYPASS captured 1", op);
      for (size_t bit = 1; bit < out.size(); ++bit)
        if (out[bit] != pattern[bit - 1]) h.fail("opcode %02x: not a 1-bit BYPASS delay at bit %zu", op, bit);
      if (h.pad_o() != h.core_o() || h.pad_oe() != h.core_oe()) h.fail("opcode %02x: pads not the core's", op);
    }
    h.drain();
    bool update_record = false;
    for (uint32_t record : h.take_delivered())
      if (vox::record_type(record) == vox::kRecUpdateIr && vox::record_value(record) == op) update_record = true;
    if (!update_record) h.fail("opcode %02x: no UPDATE_IR record with its value", op);
    if (h.errors() == errors_before) ++opcodes_ok;
  }
  h.set_random_inputs(true);
  h.tms_reset(5);
  h.tap_run();
  // Every opcode of the IR: 2^IR_LEN of them.
  const int opcodes_all = 1 << h.params().ir_len;
  char opcodes_target[16];
  snprintf(opcodes_target, sizeof opcodes_target, "%d", opcodes_all);
  h.figure("opcodes_checked", opcodes_ok, opcodes_target, opcodes_ok == opcodes_all);

  // ---- BSR under SAMPLE/PRELOAD and EXTEST with random patterns and random
  // core values; the harness checks every captured bit against the model.
  for (int round = 0; round < kBsrRounds; ++round) {
    const std::vector<uint8_t> preload = random_bits(h, cells);
    h.ir_scan(h.params().sample_op, vox::kRunIdle);
    h.dr_scan(preload, vox::kRunIdle);
    h.tap_run();
    if (h.pad_o() != h.core_o() || h.pad_oe() != h.core_oe()) h.fail("PRELOAD moved the pads");
    h.ir_scan(h.params().extest_op, vox::kRunIdle);
    h.tap_run();
    expect_update_pins(h, preload, "EXTEST after PRELOAD");
    const std::vector<uint8_t> pattern = random_bits(h, cells);
    h.dr_scan(pattern, h.chance(0.5) ? vox::kRunIdle : vox::kSelectDr);
    h.tap_run();
    expect_update_pins(h, pattern, "EXTEST update");
    h.tms_reset(5);
    h.tap_run();
  }

  // ---- Capture-IR bit 2 follows guard_tripped.
  if (!h.commit_threshold(kTripThreshold)) h.fail("threshold %u refused", kTripThreshold);
  h.ir_scan(h.params().extest_op, vox::kRunIdle);
  h.tap_run();
  if (!h.run_until([&h] { return h.guard_tripped(); }, 4 * kTripThreshold)) h.fail("no trip for the status bit");
  size_t first = h.ir_scan(h.params().bypass_op(), vox::kRunIdle);
  h.tap_run();
  uint32_t capture = h.tdo_word(first, h.params().ir_len);
  if (capture != (kCaptureIrFixed | kCaptureIrStatus))
    h.fail("Capture-IR with the guard tripped shifted out %02x, expected %02x", capture,
           kCaptureIrFixed | kCaptureIrStatus);
  h.tms_reset(5);
  h.tap_run();
  if (!h.run_until([&h] { return !h.guard_tripped(); }, 32)) h.fail("no release");
  first = h.ir_scan(h.params().bypass_op(), vox::kRunIdle);
  h.tap_run();
  capture = h.tdo_word(first, h.params().ir_len);
  if (capture != kCaptureIrFixed)
    h.fail("Capture-IR after the release shifted out %02x, expected %02x", capture, kCaptureIrFixed);
  h.drain();
  h.note("%llu TDO bits compared with the model", static_cast<unsigned long long>(h.tdo_checks()));
  h.finish("test_tap");
}
