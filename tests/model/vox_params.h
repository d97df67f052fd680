// Parameters of the vox_scan build under test, and the record and
// config-word formats of the specification's Events and Configuration
// sections. The values come from the build's parameter set
// (vox_build_params.h, generated from tests/top/params.mk), the same set the
// Verilated top is built with.
#pragma once
#include <cstdint>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "vox_build_params.h"

namespace vox {

// Pins as a vector of bits from a mask (pin 0 in bit 0).
inline std::vector<uint8_t> pins_of_mask(uint64_t mask, int pins) {
  std::vector<uint8_t> bits(pins);
  for (int pin = 0; pin < pins; ++pin) bits[pin] = pin < 64 ? (mask >> pin) & 1u : 0;
  return bits;
}

struct VoxParams {
  int n_bidir = static_cast<int>(VOX_N_BIDIR);
  int n_in = static_cast<int>(VOX_N_IN);
  int ir_len = static_cast<int>(VOX_IR_LEN);
  uint32_t idcode = static_cast<uint32_t>(VOX_IDCODE);
  uint32_t idcode_op = static_cast<uint32_t>(VOX_IDCODE_OP);
  uint32_t sample_op = static_cast<uint32_t>(VOX_SAMPLE_OP);
  uint32_t extest_op = static_cast<uint32_t>(VOX_EXTEST_OP);
  uint32_t stall_cycles = static_cast<uint32_t>(VOX_STALL_CYCLES);
  std::vector<uint8_t> reset_safe_o = pins_of_mask(VOX_RESET_SAFE_O, VOX_N_BIDIR);
  std::vector<uint8_t> reset_safe_oe = pins_of_mask(VOX_RESET_SAFE_OE, VOX_N_BIDIR);

  int n_cells() const { return 3 * n_bidir + n_in; }
  int n_pads() const { return n_bidir + n_in; }
  int n_banks() const { return (n_bidir + kBankWidth - 1) / kBankWidth; }
  uint32_t bypass_op() const { return (1u << ir_len) - 1u; }

  static constexpr int kBankWidth = 16;
};

// Event record fields: [31:28] type, [27] lost, [26:20] tag, [19:0] value.
enum RecordType : uint32_t {
  kRecUpdateIr = 1,
  kRecTapReset = 2,
  kRecTrip = 3,
  kRecRelease = 4,
  kRecCommit = 5,
  kRecCfgError = 6,
  kRecReadback = 7,
};

enum ResetCause : uint32_t { kResetCauseTms = 1, kResetCauseTrst = 2 };
enum TripCause : uint32_t { kTripCauseStall = 1, kTripCauseSystemReset = 2 };

enum CfgErrorCode : uint32_t {
  kCfgOk = 0,
  kCfgBadIndex = 1,
  kCfgBadValue = 2,
  kCfgThresholdLow = 3,
  kCfgLocked = 4,
  kCfgPoisoned = 5,
};

constexpr uint32_t kLostBit = 1u << 27;
constexpr uint32_t kValueMask = 0xFFFFFu;
constexpr uint32_t kStallMinThreshold = 64;
constexpr uint32_t kCommitCountMask = 0xFFFFFu;

// Config word indices.
constexpr uint32_t kCfgSafeOBase = 0x00;
constexpr uint32_t kCfgSafeOeBase = 0x10;
constexpr uint32_t kCfgThreshold = 0x20;
// Read-only fields: READ only.
constexpr uint32_t kCfgStatus = 0x30;
constexpr uint32_t kCfgCommitCount = 0x31;
constexpr uint32_t kCfgStallCount = 0x32;
constexpr uint32_t kCfgCommit = 0x40;
constexpr uint32_t kCfgDiscard = 0x41;
constexpr uint32_t kCfgReadBit = 0x80;
// In a READ index: the shadow set instead of the active set; the field is
// index[5:0].
constexpr uint32_t kCfgShadowBit = 0x40;
constexpr uint32_t kCfgReadFieldMask = 0x3F;

// STATUS value: [1:0] guard state, [2] cfg_lock, [3] poisoned, [4] owned.
enum GuardStateCode : uint32_t {
  kGuardInit = 0,
  kGuardIdle = 1,
  kGuardArmed = 2,
  kGuardTripped = 3,
};
constexpr uint32_t kStatusLockBit = 1u << 2;
constexpr uint32_t kStatusPoisonedBit = 1u << 3;
constexpr uint32_t kStatusOwnedBit = 1u << 4;
constexpr uint32_t kStallCountMax = (1u << 20) - 1;

inline uint32_t make_record(uint32_t type, bool lost, uint32_t tag, uint32_t value) {
  return (type << 28) | (lost ? kLostBit : 0u) | ((tag & 0x7Fu) << 20) | (value & kValueMask);
}
inline uint32_t record_type(uint32_t rec) { return rec >> 28; }
inline bool record_lost(uint32_t rec) { return (rec & kLostBit) != 0; }
inline uint32_t record_tag(uint32_t rec) { return (rec >> 20) & 0x7Fu; }
inline uint32_t record_value(uint32_t rec) { return rec & kValueMask; }
inline uint32_t cfg_word(uint32_t index, uint32_t value) {
  return (index << 24) | (value & 0xFFFFFFu);
}

// An expected record: type, lost and tag exactly, and a value that is
// exact, one of a few alternatives (STATUS sampled while a synchronizer may
// or may not have moved), or inside a range (the stall counter, whose
// synchronizer phase is not deterministic).
struct RecordMatch {
  uint32_t record = 0;
  std::vector<uint32_t> alternatives;
  bool ranged = false;
  uint32_t low = 0;
  uint32_t high = 0;

  RecordMatch() = default;
  RecordMatch(uint32_t exact) : record(exact) {}  // NOLINT: an exact record is a match
  static RecordMatch one_of(uint32_t head, std::vector<uint32_t> values) {
    RecordMatch match(head & ~kValueMask);
    match.alternatives = std::move(values);
    return match;
  }
  static RecordMatch range(uint32_t head, uint32_t low_value, uint32_t high_value) {
    RecordMatch match(head & ~kValueMask);
    match.ranged = true;
    match.low = low_value;
    match.high = high_value;
    return match;
  }
  bool exact() const { return !ranged && alternatives.empty(); }
  // rec and the expectation without their lost bits.
  bool matches(uint32_t rec) const {
    const uint32_t bare = rec & ~kLostBit;
    const uint32_t head = record & ~kLostBit;
    if (exact()) return bare == head;
    if ((bare & ~kValueMask) != (head & ~kValueMask)) return false;
    const uint32_t value = record_value(bare);
    if (ranged) return value >= low && value <= high;
    for (uint32_t alternative : alternatives)
      if (value == alternative) return true;
    return false;
  }
  std::string describe() const {
    char text[96];
    if (exact()) {
      snprintf(text, sizeof text, "0x%08x", record);
    } else if (ranged) {
      snprintf(text, sizeof text, "0x%08x with value %u..%u", record & ~kValueMask, low, high);
    } else {
      std::string values;
      for (uint32_t alternative : alternatives) {
        char one[16];
        snprintf(one, sizeof one, "%s0x%x", values.empty() ? "" : "|", alternative);
        values += one;
      }
      snprintf(text, sizeof text, "0x%08x with value %s", record & ~kValueMask, values.c_str());
    }
    return text;
  }
};

// What a READ of STATUS or of the stall counter samples from the guard, as
// the guard model bounds it in the deciding cycle: the guard states and
// owned levels that are possible (cfg_lock follows from them), and the
// stall counter's range. The default knows nothing.
struct GuardView {
  std::vector<uint32_t> states = {kGuardInit, kGuardIdle, kGuardArmed, kGuardTripped};
  std::vector<bool> owned = {false, true};
  uint32_t stall_low = 0;
  uint32_t stall_high = kStallCountMax;
};

// Record sources of the lost rule.
enum RecordSource : int { kSrcTck = 0, kSrcGuard = 1, kSrcCfg = 2, kSrcNone = 3 };
inline RecordSource record_source(uint32_t rec) {
  switch (record_type(rec)) {
    case kRecUpdateIr:
    case kRecTapReset: return kSrcTck;
    case kRecTrip:
    case kRecRelease: return kSrcGuard;
    case kRecCommit:
    case kRecCfgError:
    case kRecReadback: return kSrcCfg;
    default: return kSrcNone;
  }
}

}  // namespace vox
