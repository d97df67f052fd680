// Event scoreboard for m_evt, from doc/spec.rst (Events, lost rule): the
// records of each source arrive in birth order; one may be missing only where
// the next delivered record of its source carries lost = 1, or where rst_sys
// may have cleared it; config records are never lost. A record known to be
// refused at its birth (a TCK event while the event FIFO's write side is in
// reset) is never delivered and must be reported by lost = 1 on the next
// record of its source, unless trst_n, seen at a tck edge in that reset,
// clears the report. An expected record may leave its value to a window
// (RecordMatch).
#pragma once
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <set>
#include <string>

#include "vox_params.h"

namespace vox {

// One source's expected records against its delivered ones. Records of a
// source can be equal (every stall TRIP is the same word), so which expected
// record a delivered one stands for may only be settled by later ones: every
// reading that is still consistent with the lost rule is kept, and a record
// fails only when no reading remains.
class LostRuleSequence {
 public:
  // optional: the record may vanish without a lost flag (rst_sys may clear
  // it, or it is born before the power-up reset ends).
  void expect(const RecordMatch& match, bool optional = false) {
    RecordMatch bare = match;
    bare.record &= ~kLostBit;
    entries_.push_back({bare, optional, false});
    ++expected_;
  }

  // A record refused at its birth: it is never delivered, and the next
  // delivered record of the source must carry lost = 1 (unless its report
  // is cleared first: clear_refused(), or reset_pending() for a record
  // refused by a full FIFO before rst_sys).
  void expect_refused(const RecordMatch& match) {
    RecordMatch bare = match;
    bare.record &= ~kLostBit;
    entries_.push_back({bare, false, true});
    ++expected_;
    ++refused_;
  }

  // rst_sys clears the source's slots, registers and lost flag: whatever is
  // not yet delivered may vanish.
  void reset_pending() {
    for (auto& entry : entries_) entry.optional = true;
  }

  void mark_last_optional() {
    if (!entries_.empty()) entries_.back().optional = true;
  }

  // The report of refused records is cleared: they may vanish silently.
  void clear_refused() {
    for (auto& entry : entries_)
      if (entry.refused) entry.optional = true;
  }

  // A delivered record; returns an empty string or an error text. lost_legal
  // is false for a source that never drops.
  std::string receive(uint32_t record, bool lost_legal = true) {
    ++received_;
    const bool lost = record_lost(record);
    if (lost) ++lost_seen_;
    const uint32_t bare = record & ~kLostBit;
    char text[384];
    if (lost && !lost_legal) {
      snprintf(text, sizeof text, "record 0x%08x carries lost = 1 but its source never drops",
               record);
      return text;
    }
    std::set<uint64_t> next;
    const uint64_t end = base_ + entries_.size();
    for (uint64_t pos : positions_) {
      if (!lost) {
        // No gap, or a gap of records that may vanish silently.
        // A refused record is never delivered and never passed silently.
        for (uint64_t at = pos; at < end; ++at) {
          const Entry& entry = entries_[at - base_];
          if (!entry.refused && entry.match.matches(bare)) next.insert(at + 1);
          if (!entry.optional) break;
        }
      } else {
        // At least one record of the source is missing right before it.
        for (uint64_t at = pos + 1; at < end; ++at) {
          const Entry& entry = entries_[at - base_];
          if (!entry.refused && entry.match.matches(bare)) next.insert(at + 1);
        }
      }
    }
    if (next.empty()) {
      snprintf(text, sizeof text,
               "record 0x%08x (lost = %d) fits no reading of the expected order: next expected "
               "%s; %llu expected, %llu received",
               record, lost, describe_next().c_str(),
               static_cast<unsigned long long>(expected_),
               static_cast<unsigned long long>(received_));
      // The record is counted as extra; the readings stay as they were.
      return text;
    }
    positions_.swap(next);
    // Entries before the earliest reading can no longer be matched.
    const uint64_t first = *positions_.begin();
    while (base_ < first) {
      entries_.pop_front();
      ++base_;
    }
    return "";
  }

  // Expected records not yet delivered that may not vanish silently, in the
  // reading that leaves the fewest. A refused record waits for the source's
  // next record, not for a delivery, so it is not counted.
  size_t pending_mandatory() const {
    size_t best = SIZE_MAX;
    for (uint64_t pos : positions_) {
      size_t count = 0;
      for (uint64_t at = pos; at < base_ + entries_.size(); ++at) {
        const Entry& entry = entries_[at - base_];
        if (!entry.optional && !entry.refused) ++count;
      }
      best = std::min(best, count);
    }
    return best;
  }
  // Refused records that no delivered record has reported yet, in the
  // reading that leaves the fewest.
  size_t pending_refused() const {
    size_t best = SIZE_MAX;
    for (uint64_t pos : positions_) {
      size_t count = 0;
      for (uint64_t at = pos; at < base_ + entries_.size(); ++at) {
        const Entry& entry = entries_[at - base_];
        if (!entry.optional && entry.refused) ++count;
      }
      best = std::min(best, count);
    }
    return best;
  }
  // Expected records not yet delivered, in the reading that leaves the
  // fewest.
  size_t pending() const { return static_cast<size_t>(base_ + entries_.size() - *positions_.rbegin()); }
  // Every mandatory expected record delivered or reported lost, in some
  // reading.
  bool complete() const { return pending_mandatory() == 0; }
  size_t readings() const { return positions_.size(); }

  std::string describe_next() const {
    const uint64_t pos = *positions_.begin();
    const uint64_t end = base_ + entries_.size();
    if (pos >= end) return "nothing (all delivered)";
    const Entry& entry = entries_[pos - base_];
    char text[192];
    snprintf(text, sizeof text, "%s%s (+%llu more, %zu reading%s)",
             entry.match.describe().c_str(),
             entry.refused ? (entry.optional ? " refused, optional" : " refused (lost = 1 next)")
                           : (entry.optional ? " optional" : ""), static_cast<unsigned long long>(end - pos - 1),
             positions_.size(), positions_.size() == 1 ? "" : "s");
    return text;
  }

  uint64_t expected() const { return expected_; }
  uint64_t received() const { return received_; }
  uint64_t lost_seen() const { return lost_seen_; }
  uint64_t refused() const { return refused_; }

 private:
  struct Entry {
    RecordMatch match;
    bool optional;
    // Refused at its birth: never delivered, reported by lost = 1.
    bool refused;
  };

  // entries_[0] is expected record number base_; a reading is the number of
  // the next expected record it has not yet passed.
  std::deque<Entry> entries_;
  uint64_t base_ = 0;
  std::set<uint64_t> positions_ = {0};
  uint64_t expected_ = 0;
  uint64_t received_ = 0;
  uint64_t lost_seen_ = 0;
  uint64_t refused_ = 0;
};

// The three sources of the lost rule: TCK records, guard records and config
// records (never dropped).
class Scoreboard {
 public:
  void expect(const RecordMatch& match, bool optional = false) {
    const RecordSource source = record_source(match.record);
    if (source != kSrcNone) sources_[source].expect(match, optional);
  }

  void expect_refused(const RecordMatch& match) {
    const RecordSource source = record_source(match.record);
    if (source != kSrcNone) sources_[source].expect_refused(match);
  }

  void reset_pending() {
    for (auto& source : sources_) source.reset_pending();
  }

  void mark_last_optional(RecordSource source) { sources_[source].mark_last_optional(); }
  void clear_refused(RecordSource source) { sources_[source].clear_refused(); }

  // A delivered record; returns an empty string or an error text.
  std::string receive(uint32_t record) {
    const RecordSource source = record_source(record);
    if (source == kSrcNone) {
      char text[64];
      snprintf(text, sizeof text, "record 0x%08x has an unknown type", record);
      return text;
    }
    return sources_[source].receive(record, source != kSrcCfg);
  }

  int pending_mandatory(RecordSource source) const {
    return static_cast<int>(sources_[source].pending_mandatory());
  }
  size_t pending(RecordSource source) const { return sources_[source].pending(); }
  bool complete(RecordSource source) const { return sources_[source].complete(); }
  size_t pending_refused(RecordSource source) const { return sources_[source].pending_refused(); }
  std::string describe_front(RecordSource source) const {
    return sources_[source].describe_next();
  }
  const LostRuleSequence& source(RecordSource source) const { return sources_[source]; }

  uint64_t expected(RecordSource source) const { return sources_[source].expected(); }
  uint64_t received(RecordSource source) const { return sources_[source].received(); }
  uint64_t lost_seen(RecordSource source) const { return sources_[source].lost_seen(); }

 private:
  LostRuleSequence sources_[3];
};

}  // namespace vox
