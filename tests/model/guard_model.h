// Stall-guard reference of vox_scan as a window of allowed edges, from
// doc/spec.rst (Stall guard, Latency budget). A level synchronizer may take
// one edge more than the nominal two, so the model bounds when a trip,
// release or lock may happen and checks the design's guard outputs.
#pragma once
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <optional>
#include <string>
#include <vector>

#include "vox_params.h"

namespace vox {

// A TCK-domain level with the times of its last changes (picoseconds).
class LevelHistory {
 public:
  void set(uint64_t time, bool level) {
    if (level == level_) return;
    level_ = level;
    (level ? last_rise_ : last_fall_) = time;
  }
  bool level() const { return level_; }
  uint64_t last_rise() const { return last_rise_; }
  uint64_t last_fall() const { return last_fall_; }
  uint64_t last_change() const { return std::max(last_rise_, last_fall_); }

 private:
  bool level_ = false;
  uint64_t last_rise_ = 0;
  uint64_t last_fall_ = 0;
};

// clk_sys rising edges are at n * period; edge n is "cycle n". The TCK-side
// levels are sampled at every edge. What the guard acts on at edge n is the
// synchronizer output, which is the level sampled at edge n - 2 (nominal) or
// n - 3 (first flop resolved late).
class GuardModel {
 public:
  enum Phase { kInit, kUntripped, kTripped };

  // Threshold changes take this many edges to be certain at the counter.
  static constexpr uint64_t kThresholdSettle = 4;

  explicit GuardModel(uint64_t period_ps) : period_(period_ps) {}

  // ---- inputs from the TCK model (times in picoseconds)
  // A change of tck_activity: a rising edge of tck, or trst_n clearing a 1.
  void activity(uint64_t time) {
    last_activity_ = time;
    activity_e1_.push_back(time / period_ + 1);
    if (activity_e1_.size() > kKeep) activity_e1_.pop_front();
  }
  void owned(uint64_t time, bool level) { owned_.set(time, level); }
  void tlr(uint64_t time, bool level) { tlr_.set(time, level); }
  void threshold(uint64_t time, uint32_t value) {
    if (value == threshold_) return;
    threshold_prev_ = threshold_;
    threshold_change_edge_ = time / period_;
    threshold_ = value;
  }

  struct EdgeResult {
    std::vector<std::string> errors;
    std::optional<uint32_t> record;
    bool stall_trip = false;
  };

  // Samples the TCK-side levels at the clk_sys edge at time. Call before
  // the design evaluates that edge (levels change only at tck events and
  // trst_n, never at a clk_sys edge).
  void sample(uint64_t time) {
    const uint64_t edge = time / period_;
    edge_ = edge;
    owned_s_.push_back(owned_.level());
    tlr_s_.push_back(tlr_.level());
    if (owned_s_.size() > kKeep) owned_s_.pop_front();
    if (tlr_s_.size() > kKeep) tlr_s_.pop_front();
    if (owned_.level()) {
      if (!owned_run_) owned_run_start_ = edge;
      owned_run_ = true;
    } else {
      owned_run_ = false;
    }
  }

  // The design's guard_tripped and guard_override after the edge sampled
  // last; rst_sampled is rst_sys as that edge sampled it.
  EdgeResult edge(bool rst_sampled, bool tripped, bool override_level) {
    EdgeResult result;
    char text[256];
    const uint64_t n = edge_;
    const int own_seen = seen(owned_s_, 0);
    if (rst_sampled) {
      if (tripped) result.errors.push_back("guard_tripped is 1 while rst_sys is asserted");
      if (own_seen >= 0 && override_level != (own_seen == 1)) {
        snprintf(text, sizeof text, "under rst_sys guard_override=%d but the owned level is %d",
                 override_level, own_seen);
        result.errors.push_back(text);
      }
      phase_ = kInit;
      last_rst_edge_ = n;
      return result;
    }
    if (phase_ == kInit) {
      // First edge after the release: INIT decides from the owned level.
      // The counter was held at the reload value through the reset, as if an
      // activity pulse had been seen at the last reset edge.
      reset_e1_ = last_rst_edge_ >= 2 ? last_rst_edge_ - 2 : 0;
      if (tripped) {
        if (own_seen == 0) result.errors.push_back("TRIP at rst_sys release with pins not owned");
        if (!override_level) result.errors.push_back("guard_tripped without guard_override");
        phase_ = kTripped;
        result.record = make_record(kRecTrip, false, 0, kTripCauseSystemReset);
      } else {
        if (own_seen == 1)
          result.errors.push_back("pins owned at rst_sys release but no TRIP (system reset)");
        if (override_level) result.errors.push_back("guard_override without guard_tripped");
        phase_ = kUntripped;
      }
      return result;
    }
    if (phase_ == kUntripped) {
      if (tripped) {
        if (!override_level) result.errors.push_back("guard_tripped without guard_override");
        // ARMED before this edge and still owned at it.
        if (seen(owned_s_, 0) == 0 || seen(owned_s_, 1) == 0)
          result.errors.push_back("trip while the pins were not test-owned");
        // A pulse certainly seen by edge n - 2 reloads the counter or blocks
        // the expired flag: the trip needs its pulse at or before n - T.
        const uint64_t low = threshold_low(n);
        const uint64_t certain = last_certain_e1(n);
        if (n < certain + low + 1 && allow_early_trips_) {
          // Outside f_tck <= f_clk_sys / 4 the toggle may alias, which can
          // only make the trip earlier (spec: Latency budget, Aliasing).
          ++early_trips_;
        } else if (n < certain + low + 1) {
          snprintf(text, sizeof text,
                   "early trip at edge %llu: the guard saw activity at edge %llu (e1), "
                   "threshold %llu, first legal trip edge %llu",
                   static_cast<unsigned long long>(n), static_cast<unsigned long long>(certain),
                   static_cast<unsigned long long>(low),
                   static_cast<unsigned long long>(certain + low + 1));
          result.errors.push_back(text);
        }
        phase_ = kTripped;
        result.record = make_record(kRecTrip, false, 0, kTripCauseStall);
        result.stall_trip = true;
        return result;
      }
      if (override_level) result.errors.push_back("guard_override without guard_tripped");
      // Late: owned without a break since owned_run_start_, so ARMED at the
      // latest by owned_run_start_ + 3, and no activity for T + 2 edges
      // after the last one (pulse by e1 + 2, trip at pulse + T).
      if (owned_run_ && owned_s_.size() >= 3 && at(owned_s_, 2)) {
        const uint64_t high = threshold_high(n);
        const uint64_t last_e1 = std::max(latest_e1(), reset_e1_);
        const uint64_t deadline = std::max(last_e1 + high + 2, owned_run_start_ + 4);
        if (n >= deadline && late_reported_ != last_e1) {
          late_reported_ = last_e1;
          snprintf(text, sizeof text,
                   "no trip by edge %llu: last activity e1 %llu, threshold %llu, owned since "
                   "edge %llu",
                   static_cast<unsigned long long>(n), static_cast<unsigned long long>(last_e1),
                   static_cast<unsigned long long>(high),
                   static_cast<unsigned long long>(owned_run_start_));
          result.errors.push_back(text);
        }
      }
      return result;
    }
    // TRIPPED: only a seen Test-Logic-Reset releases.
    const int tlr_seen = seen(tlr_s_, 0);
    if (!tripped) {
      if (tlr_seen == 0) result.errors.push_back("guard released without Test-Logic-Reset");
      if (override_level) result.errors.push_back("guard_override without guard_tripped");
      phase_ = kUntripped;
      result.record = make_record(kRecRelease, false, 0, 0);
      return result;
    }
    if (!override_level) result.errors.push_back("TRIPPED without guard_override");
    if (tlr_seen == 1 && release_reported_ != tlr_.last_rise()) {
      release_reported_ = tlr_.last_rise();
      snprintf(text, sizeof text,
               "no RELEASE at edge %llu although Test-Logic-Reset was sampled at edges %llu "
               "and %llu",
               static_cast<unsigned long long>(n), static_cast<unsigned long long>(n - 3),
               static_cast<unsigned long long>(n - 2));
      result.errors.push_back(text);
    }
    return result;
  }

  // Allowed cfg_lock as the next edge samples it: 0, 1, or -1 for either.
  // Uses the levels sampled up to the last edge.
  int cfg_lock_expect() const {
    if (phase_ != kUntripped) return 1;
    // At the next edge n+1 the guard sees levels of edges n-1 or n-2, and it
    // is ARMED if it saw owned at edge n (levels of n-2 or n-3).
    const bool a1 = at(owned_s_, 1), a2 = at(owned_s_, 2), a3 = at(owned_s_, 3);
    if (a1 && a2) return 1;
    if (!a1 && !a2 && !a3) return 0;
    return -1;
  }

  // What a config READ applied at the edge sampled last may read from the
  // guard (spec: Configuration, STATUS; Latency budget): the guard's state,
  // owned level and stall counter as they stand in the cycle before that
  // edge. Call after sample() and before edge() for that edge. The stall
  // counter's window assumes f_tck <= f_clk_sys / 4: every toggle reloads it.
  GuardView read_view() const {
    GuardView view;
    // The synchronized owned level after the previous edge, and what the
    // guard acted on at that edge (IDLE <-> ARMED follows it).
    const int owned_now = seen(owned_s_, 0);
    const int owned_acted = seen(owned_s_, 1);
    if (owned_now < 0) {
      view.owned = {false, true};
    } else {
      view.owned = {owned_now == 1};
    }
    if (phase_ == kTripped) {
      view.states = {kGuardTripped};
    } else if (phase_ == kInit) {
      view.states = {kGuardInit};
    } else if (owned_acted < 0) {
      view.states = {kGuardIdle, kGuardArmed};
    } else {
      view.states = {owned_acted == 1 ? kGuardArmed : kGuardIdle};
    }
    // Stall counter after edge h = edge_ - 1: the last reload is at the last
    // rst_sys edge or at S + 1 of the last activity, S + 1 in [e1 + 2, e1 +
    // 3]; it counts up from 3 after it and saturates.
    const uint64_t h = edge_ >= 1 ? edge_ - 1 : 0;
    const uint64_t reset_reload = last_rst_edge_;
    auto reload_range = [reset_reload](uint64_t e1, uint64_t* early, uint64_t* late) {
      *early = std::max(e1 + 2, reset_reload);
      *late = std::max(e1 + 3, reset_reload);
    };
    uint64_t early = reset_reload, late = reset_reload;
    if (!activity_e1_.empty()) reload_range(activity_e1_.back(), &early, &late);
    auto count_at = [h](uint64_t reload) -> uint32_t {
      const uint64_t count = kReload + (h - reload);
      return static_cast<uint32_t>(std::min<uint64_t>(count, kStallCountMax));
    };
    if (late <= h) {
      view.stall_low = count_at(late);
      view.stall_high = count_at(early);
    } else {
      // The last reload may still be ahead: anything from the reload value
      // up to the count since the activity before it.
      uint64_t prev_early = reset_reload, prev_late = reset_reload;
      if (activity_e1_.size() >= 2)
        reload_range(activity_e1_[activity_e1_.size() - 2], &prev_early, &prev_late);
      view.stall_low = kReload;
      view.stall_high = prev_early <= h ? count_at(prev_early) : kStallCountMax;
    }
    return view;
  }

  // tck faster than f_clk_sys / 4: a trip earlier than the activity the
  // model saw allows is counted instead of failed; late trips still fail.
  void allow_early_trips(bool allow) { allow_early_trips_ = allow; }
  uint64_t early_trips() const { return early_trips_; }

  Phase phase() const { return phase_; }
  uint64_t last_activity() const { return last_activity_; }
  const LevelHistory& owned_history() const { return owned_; }
  const LevelHistory& tlr_history() const { return tlr_; }
  uint32_t threshold() const { return threshold_; }

 private:
  static constexpr size_t kKeep = 16;
  // STALL_RELOAD_VALUE: an activity pulse and rst_sys load the counter with it.
  static constexpr uint64_t kReload = 3;

  // Level sampled k edges before the last sampled edge.
  static bool at(const std::deque<bool>& samples, size_t k) {
    if (samples.size() <= k) return false;
    return samples[samples.size() - 1 - k];
  }
  // What the guard's synchronizer shows at edge (last - back): 0, 1, or -1
  // when the nominal and the late sample differ.
  static int seen(const std::deque<bool>& samples, size_t back) {
    if (samples.size() < back + 4) return -1;
    const bool nominal = at(samples, back + 2);
    const bool late = at(samples, back + 3);
    if (nominal != late) return -1;
    return nominal ? 1 : 0;
  }
  uint64_t latest_e1() const { return activity_e1_.empty() ? 0 : activity_e1_.back(); }
  // The latest activity whose pulse is certainly seen by edge n - 2.
  uint64_t last_certain_e1(uint64_t n) const {
    uint64_t best = reset_e1_;
    for (uint64_t e1 : activity_e1_)
      if (e1 + 4 <= n) best = std::max(best, e1);
    return best;
  }
  uint64_t threshold_low(uint64_t n) const {
    if (n < threshold_change_edge_ + kThresholdSettle) return std::min(threshold_, threshold_prev_);
    return threshold_;
  }
  uint64_t threshold_high(uint64_t n) const {
    if (n < threshold_change_edge_ + kThresholdSettle) return std::max(threshold_, threshold_prev_);
    return threshold_;
  }

  uint64_t period_;
  bool allow_early_trips_ = false;
  uint64_t early_trips_ = 0;
  Phase phase_ = kInit;
  uint64_t edge_ = 0;
  uint64_t last_rst_edge_ = 0;
  uint64_t reset_e1_ = 0;
  uint64_t last_activity_ = 0;
  std::deque<uint64_t> activity_e1_;
  std::deque<bool> owned_s_;
  std::deque<bool> tlr_s_;
  bool owned_run_ = false;
  uint64_t owned_run_start_ = 0;
  uint64_t late_reported_ = UINT64_MAX;
  uint64_t release_reported_ = UINT64_MAX;
  uint32_t threshold_ = 0;
  uint32_t threshold_prev_ = 0;
  uint64_t threshold_change_edge_ = 0;
  LevelHistory owned_;
  LevelHistory tlr_;
};

// The guard's record slots (spec: Trip and release records): one pending
// TRIP and one pending RELEASE, the older offered first; a slot taken by
// evt_arb in a cycle is free for a new record in that cycle; a record whose
// slot is full is dropped and the next record that enters a slot carries
// lost = 1; rst_sys clears both slots and the flag. Births come from the guard
// model, takes from evt_arb's output register as the ports show it.
class GuardRecordSlots {
 public:
  struct EdgeResult {
    std::string error;
    bool dropped = false;
  };

  // One clk_sys edge. taken: the guard record evt_arb loaded into its output
  // register at this edge; born: the guard record born at this edge (lost =
  // 0 as the guard model gives it).
  EdgeResult edge(bool rst_sampled, std::optional<uint32_t> taken,
                  std::optional<uint32_t> born) {
    EdgeResult result;
    char text[200];
    if (rst_sampled) {
      slots_[0].reset();
      slots_[1].reset();
      lost_pending_ = false;
      return result;
    }
    if (taken) {
      const int offered = offered_slot();
      if (offered < 0) {
        snprintf(text, sizeof text, "guard record 0x%08x taken while both slots are empty",
                 *taken);
        result.error = text;
      } else {
        if (*taken != *slots_[offered]) {
          snprintf(text, sizeof text,
                   "guard record 0x%08x taken, the older pending one is 0x%08x", *taken,
                   *slots_[offered]);
          result.error = text;
        }
        slots_[offered].reset();
      }
    }
    if (born) {
      const int slot = record_type(*born) == kRecTrip ? 0 : 1;
      if (slots_[slot]) {
        result.dropped = true;
        lost_pending_ = true;
        ++drops_;
      } else {
        slots_[slot] = *born | (lost_pending_ ? kLostBit : 0u);
        lost_pending_ = false;
        // The slot that stays occupied across a push is the older one.
        if (slots_[1 - slot]) older_ = 1 - slot;
      }
    }
    return result;
  }

  uint64_t drops() const { return drops_; }
  bool empty() const { return !slots_[0] && !slots_[1]; }

 private:
  int offered_slot() const {
    if (slots_[0] && slots_[1]) return older_;
    if (slots_[0]) return 0;
    if (slots_[1]) return 1;
    return -1;
  }

  std::optional<uint32_t> slots_[2];
  int older_ = 0;
  bool lost_pending_ = false;
  uint64_t drops_ = 0;
};

}  // namespace vox
