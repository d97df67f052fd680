// clk_sys configuration reference of vox_scan, from doc/spec.rst
// (Configuration): shadow and active sets, the error checks in their order,
// poison, DISCARD, READ of either set and of the read-only fields (STATUS,
// commit count, stall counter), locked COMMIT and the commit count.
#pragma once
#include <cstdint>
#include <optional>
#include <vector>

#include "vox_params.h"

namespace vox {

struct CfgSet {
  std::vector<uint8_t> safe_o;
  std::vector<uint8_t> safe_oe;
  uint32_t threshold = 0;
  bool operator==(const CfgSet& other) const {
    return safe_o == other.safe_o && safe_oe == other.safe_oe && threshold == other.threshold;
  }
  bool operator!=(const CfgSet& other) const { return !(*this == other); }
};

class CfgModel {
 public:
  explicit CfgModel(const VoxParams& params) : params_(params) { reset(); }

  // rst_sys: both sets from the parameters, poison and commit count cleared.
  void reset() {
    active.safe_o = params_.reset_safe_o;
    active.safe_oe = params_.reset_safe_oe;
    active.threshold = params_.stall_cycles;
    shadow = active;
    poisoned = false;
    commit_count = 0;
  }

  // Codes 1 to 3: the checks that depend on the word alone.
  uint32_t static_error(uint32_t word) const {
    const uint32_t index = word >> 24;
    const uint32_t value = word & 0xFFFFFFu;
    if (index & kCfgReadBit) {
      const bool shadow_read = (index & kCfgShadowBit) != 0;
      if (!is_readable(index & kCfgReadFieldMask, shadow_read)) return kCfgBadIndex;
      return value != 0 ? kCfgBadValue : kCfgOk;
    }
    if (is_bank_index(index)) {
      const int bank = static_cast<int>(index & 0x0Fu);
      if (bank >= params_.n_banks()) return kCfgBadIndex;
      return (value & ~bank_mask(bank)) != 0 ? kCfgBadValue : kCfgOk;
    }
    if (index == kCfgThreshold) {
      if (value >> 20) return kCfgBadValue;
      return value < kStallMinThreshold ? kCfgThresholdLow : kCfgOk;
    }
    if (index == kCfgCommit || index == kCfgDiscard) {
      return value != 0 ? kCfgBadValue : kCfgOk;
    }
    // Unknown, or a write of a read-only field.
    return kCfgBadIndex;
  }

  // Whether the word produces a record (s_cfg_ready rule).
  bool makes_record(uint32_t word) const {
    const uint32_t index = word >> 24;
    if (static_error(word) != kCfgOk) return true;
    return (index & kCfgReadBit) || index == kCfgCommit;
  }

  // Apply a taken word; lock is cfg_lock in the deciding cycle and view what
  // a READ of STATUS or of the stall counter may sample then.
  std::optional<RecordMatch> apply(uint32_t word, bool lock, const GuardView& view = GuardView()) {
    const uint32_t index = word >> 24;
    const uint32_t value = word & 0xFFFFFFu;
    const uint32_t tag = index & 0x7Fu;
    const uint32_t error = static_error(word);
    if (error != kCfgOk) {
      poisoned = true;
      return RecordMatch(make_record(kRecCfgError, false, tag, error));
    }
    if (index & kCfgReadBit) return read(tag, view);
    if (is_bank_index(index)) {
      const int bank = static_cast<int>(index & 0x0Fu);
      std::vector<uint8_t>& field = (index < kCfgSafeOeBase) ? shadow.safe_o : shadow.safe_oe;
      for (int bit = 0; bit < VoxParams::kBankWidth; ++bit) {
        const int pin = bank * VoxParams::kBankWidth + bit;
        if (pin < params_.n_bidir) field[pin] = (value >> bit) & 1u;
      }
      return std::nullopt;
    }
    if (index == kCfgThreshold) {
      shadow.threshold = value;
      return std::nullopt;
    }
    if (index == kCfgDiscard) {
      shadow = active;
      poisoned = false;
      return std::nullopt;
    }
    // COMMIT: poisoned takes precedence over locked (spec: Configuration).
    if (poisoned) {
      shadow = active;
      poisoned = false;
      return RecordMatch(make_record(kRecCfgError, false, tag, kCfgPoisoned));
    }
    if (lock) return RecordMatch(make_record(kRecCfgError, false, tag, kCfgLocked));
    active = shadow;
    commit_count = (commit_count + 1) & kCommitCountMask;
    return RecordMatch(make_record(kRecCommit, false, 0, commit_count));
  }

  // READBACK of a valid READ; tag is index[6:0]. A READ changes nothing.
  RecordMatch read(uint32_t tag, const GuardView& view) const {
    const uint32_t head = make_record(kRecReadback, false, tag, 0);
    const uint32_t field = tag & kCfgReadFieldMask;
    const CfgSet& set = (tag & kCfgShadowBit) ? shadow : active;
    if (field == kCfgStatus) {
      std::vector<uint32_t> values;
      for (uint32_t state : view.states) {
        for (bool owned : view.owned) {
          // cfg_lock = owned or state != IDLE (spec: Stall guard).
          const bool lock = owned || state != kGuardIdle;
          values.push_back(state | (lock ? kStatusLockBit : 0u) |
                           (poisoned ? kStatusPoisonedBit : 0u) |
                           (owned ? kStatusOwnedBit : 0u));
        }
      }
      return RecordMatch::one_of(head, values);
    }
    if (field == kCfgCommitCount) return RecordMatch(head | commit_count);
    if (field == kCfgStallCount) return RecordMatch::range(head, view.stall_low, view.stall_high);
    return RecordMatch(head | set_field(set, field));
  }

  // A writable field of a set: a safe_o or safe_oe bank, or the threshold.
  uint32_t set_field(const CfgSet& set, uint32_t field) const {
    if (field == kCfgThreshold) return set.threshold;
    const bool is_oe = field >= kCfgSafeOeBase;
    const int bank = static_cast<int>(field & 0x0Fu);
    return bank_bits(is_oe ? set.safe_oe : set.safe_o, bank);
  }
  uint32_t read_field(uint32_t field) const { return set_field(active, field); }

  uint32_t bank_bits(const std::vector<uint8_t>& pins, int bank) const {
    uint32_t bits = 0;
    for (int bit = 0; bit < VoxParams::kBankWidth; ++bit) {
      const int pin = bank * VoxParams::kBankWidth + bit;
      if (pin < params_.n_bidir && pins[pin]) bits |= 1u << bit;
    }
    return bits;
  }

  uint32_t bank_mask(int bank) const {
    const int pins = params_.n_bidir - bank * VoxParams::kBankWidth;
    if (pins >= VoxParams::kBankWidth) return 0xFFFFu;
    if (pins <= 0) return 0;
    return (1u << pins) - 1u;
  }

  // A field that a READ may name: the banks that exist and the threshold in
  // either set; the read-only fields in the active set only.
  bool is_readable(uint32_t field, bool shadow_read) const {
    if (field == kCfgThreshold) return true;
    if (field < kCfgSafeOeBase) return static_cast<int>(field) < params_.n_banks();
    if (field < kCfgThreshold) return static_cast<int>(field - kCfgSafeOeBase) < params_.n_banks();
    if (field == kCfgStatus || field == kCfgCommitCount || field == kCfgStallCount)
      return !shadow_read;
    return false;
  }

  CfgSet active;
  CfgSet shadow;
  bool poisoned = false;
  uint32_t commit_count = 0;

 private:
  static bool is_bank_index(uint32_t index) { return index < kCfgThreshold; }
  VoxParams params_;
};

}  // namespace vox
