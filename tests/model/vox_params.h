// Parameters of the vox_scan build under test, with the defaults of
// doc/spec.rst (Parameters), and the record and config-word formats of the
// specification's Events and Configuration sections.
#pragma once
#include <cstdint>
#include <vector>

namespace vox {

struct VoxParams {
  int n_bidir = 16;
  int n_in = 4;
  int ir_len = 5;
  uint32_t idcode = 0x1B5CA0C3u;
  uint32_t idcode_op = 0x01u;
  uint32_t sample_op = 0x02u;
  uint32_t extest_op = 0x06u;
  uint32_t stall_cycles = 800000u;
  std::vector<uint8_t> reset_safe_o = std::vector<uint8_t>(16, 0);
  std::vector<uint8_t> reset_safe_oe = std::vector<uint8_t>(16, 0);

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
constexpr uint32_t kCfgCommit = 0x40;
constexpr uint32_t kCfgDiscard = 0x41;
constexpr uint32_t kCfgReadBit = 0x80;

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
