// Top-level Verilator harness of vox_scan: event loop, TAP, s_cfg and m_evt
// drivers, and the comparison with the reference model of tests/model/.
#include "top_harness.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <queue>

#include "Vvox_scan___024root.h"

namespace vox {

// The Verilated top and the reference model must be built from one parameter
// set (tests/top/params.mk); the parameters are public through
// tests/top/top_public.vlt.
using VerilatedRoot = Vvox_scan___024root;
static_assert(VerilatedRoot::vox_scan__DOT__N_BIDIR == VOX_N_BIDIR, "N_BIDIR differs");
static_assert(VerilatedRoot::vox_scan__DOT__N_IN == VOX_N_IN, "N_IN differs");
static_assert(VerilatedRoot::vox_scan__DOT__IR_LEN == VOX_IR_LEN, "IR_LEN differs");
static_assert(VerilatedRoot::vox_scan__DOT__IDCODE == VOX_IDCODE, "IDCODE differs");
static_assert(VerilatedRoot::vox_scan__DOT__IDCODE_OP == VOX_IDCODE_OP, "IDCODE_OP differs");
static_assert(VerilatedRoot::vox_scan__DOT__SAMPLE_OP == VOX_SAMPLE_OP, "SAMPLE_OP differs");
static_assert(VerilatedRoot::vox_scan__DOT__EXTEST_OP == VOX_EXTEST_OP, "EXTEST_OP differs");
static_assert(VerilatedRoot::vox_scan__DOT__STALL_CYCLES == VOX_STALL_CYCLES,
              "STALL_CYCLES differs");
static_assert(VerilatedRoot::vox_scan__DOT__RESET_SAFE_O == VOX_RESET_SAFE_O,
              "RESET_SAFE_O differs");
static_assert(VerilatedRoot::vox_scan__DOT__RESET_SAFE_OE == VOX_RESET_SAFE_OE,
              "RESET_SAFE_OE differs");
// The harness carries every pin vector in one 32-bit word.
static_assert(VOX_N_BIDIR + VOX_N_IN <= 32, "the harness handles at most 32 pins");
static_assert(VOX_IR_LEN <= 20, "the harness handles an IR of at most 20 bits");

namespace {

constexpr int kMaxFailLines = 40;
// Power-up: clk_sys cycles with both resets asserted before tck starts, the
// TMS = 1 tck cycles run under reset, and the hold after each release.
constexpr int kPowerUpCycles = 8;
constexpr int kPowerUpTckCycles = 5;
constexpr int kReleaseHoldCycles = 6;
// Checks of the pins start once the level synchronizers, which are not
// reset, have been clocked this many times.
constexpr int kSettleEdges = 4;
// The FIFO write side leaves reset on the second tck rising edge after the
// registered rst_sys falls (spec, Events): records born before the third are
// refused.
constexpr uint64_t kWrResetRises = 3;
// s_cfg_ready must be high from this many edges after rst_sys release on,
// when no config record waits.
constexpr uint64_t kReadyAfterRelease = 2;
constexpr uint64_t kQuietCycles = 16;

const char* plusarg(int argc, char** argv, const char* name) {
  const size_t len = strlen(name);
  for (int idx = 1; idx < argc; ++idx) {
    if (argv[idx][0] == '+' && strncmp(argv[idx] + 1, name, len) == 0) {
      const char* rest = argv[idx] + 1 + len;
      if (*rest == '=') return rest + 1;
      if (*rest == '\0') return rest;
    }
  }
  return nullptr;
}

}  // namespace

Harness::Harness(int argc, char** argv)
    : context_(new VerilatedContext),
      tck_model_(params_),
      cfg_model_(params_),
      guard_model_(kClkSysPeriodPs) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  if (const char* value = plusarg(argc, argv, "seed")) seed_ = static_cast<uint32_t>(atol(value));
  if (const char* value = plusarg(argc, argv, "watchdog"))
    watchdog_cycles_ = static_cast<uint64_t>(atoll(value));
  verbose_ = plusarg(argc, argv, "verbose") != nullptr;
  rng_.seed(0x9E3779B97F4A7C15ull ^ seed_);
  const char* slash = strrchr(argv[0], '/');
  test_name_ = slash ? slash + 1 : argv[0];
  dut_.reset(new Vvox_scan(context_.get(), "TOP"));
  core_o_vec_.assign(params_.n_bidir, 0);
  core_oe_vec_.assign(params_.n_bidir, 0);
  pad_i_vec_.assign(params_.n_pads(), 0);
  clk_next_ = clk_period_;
}

Harness::~Harness() { dut_->final(); }

// ---------------------------------------------------------------- results

std::string Harness::where() const {
  char text[160];
  snprintf(text, sizeof text, "cycle %llu t=%llups tap=%s", static_cast<unsigned long long>(cycle_),
           static_cast<unsigned long long>(now_), tap_state_name(tck_model_.state));
  return text;
}

void Harness::fail(const char* fmt, ...) {
  ++errors_;
  if (fail_lines_ >= kMaxFailLines) return;
  ++fail_lines_;
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("ERROR [%s] %s\n", where().c_str(), text);
  if (fail_lines_ == kMaxFailLines) printf("ERROR further errors are counted, not printed\n");
  fflush(stdout);
}

void Harness::note(const char* fmt, ...) {
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("NOTE %s\n", text);
  fflush(stdout);
}

void Harness::figure(const char* name, double value, const char* target, bool met) {
  printf("FIGURE %s value=%g target=%s %s\n", name, value, target, met ? "met" : "MISSED");
  fflush(stdout);
  if (!met) fail("figure %s = %g misses its target %s", name, value, target);
}

void Harness::finish(const char* test_name) {
  if (sim_error()) fail("simulation stopped by a bound checker, $error, $fatal or $finish");
  dut_->final();
  if (errors_ == 0) {
    printf("PASS %s seed=%u cycles=%llu\n", test_name, seed_,
           static_cast<unsigned long long>(cycle_));
    fflush(stdout);
    exit(0);
  }
  printf("FAIL %s seed=%u: %d error(s)\n", test_name, seed_, errors_);
  fflush(stdout);
  exit(1);
}

// ---------------------------------------------------------------- helpers

uint32_t Harness::mask_of(const std::vector<uint8_t>& bits) const {
  uint32_t mask = 0;
  for (size_t idx = 0; idx < bits.size() && idx < 32; ++idx)
    if (bits[idx]) mask |= 1u << idx;
  return mask;
}

bool Harness::guard_override() const { return dut_->rootp->vox_scan__DOT__guard_override; }

TapState Harness::dut_tap_state() const {
  return static_cast<TapState>(dut_->rootp->vox_scan__DOT__tap_state & 0xF);
}

uint32_t Harness::dut_ir_value() const { return dut_->rootp->vox_scan__DOT__ir_value; }

uint32_t Harness::dut_stall_count() const {
  return dut_->rootp->vox_scan__DOT__u_stall_guard__DOT__stall_count_reg;
}

uint64_t Harness::next_clk_rise() const {
  return clk_level_ ? clk_next_ + clk_period_ / 2 : clk_next_;
}

uint64_t Harness::avoid_clk_edge(uint64_t time) const {
  // tck never shares a timestamp with a clk_sys edge, so which clock moved
  // first is never a matter of evaluation order.
  if (time % (clk_period_ / 2) == 0) ++time;
  return time;
}

uint64_t Harness::tck_half(bool high) {
  const uint64_t base = high ? tck_period_ - tck_period_ / 2 : tck_period_ / 2;
  int64_t half = static_cast<int64_t>(base);
  if (tck_jitter_ > 0) {
    half += static_cast<int64_t>(rand_below(static_cast<uint32_t>(tck_jitter_) + 1)) -
            static_cast<int64_t>(tck_jitter_ / 2);
  }
  return static_cast<uint64_t>(std::max<int64_t>(half, 1));
}

// ---------------------------------------------------------------- evaluation

void Harness::eval(bool tdo_may_change, bool check_now) {
  dut_->eval();
  if (sim_error()) {
    fail("a bound checker assertion fired (message above)");
    finish(test_name_.c_str());
  }
  if (!checks_enabled_) {
    last_tdo_ = dut_->tdo;
    return;
  }
  if (!tdo_may_change && dut_->tdo != last_tdo_) fail("tdo changed outside a tck falling edge");
  last_tdo_ = dut_->tdo;
  if (check_now) check_pins();
}

void Harness::check_pins() {
  const bool override_level = guard_override();
  uint32_t exp_o, exp_oe;
  if (override_level) {
    exp_o = mask_of(cfg_model_.active.safe_o);
    exp_oe = mask_of(cfg_model_.active.safe_oe);
  } else if (tck_model_.owned()) {
    exp_o = mask_of(tck_model_.upd_o);
    exp_oe = mask_of(tck_model_.upd_oe);
  } else {
    exp_o = dut_->core_o;
    exp_oe = dut_->core_oe;
  }
  if (dut_->pad_o != exp_o || dut_->pad_oe != exp_oe) {
    fail("pads o=%04x oe=%04x, model %04x/%04x (override %d, owned %d, core %04x/%04x)",
         dut_->pad_o, dut_->pad_oe, exp_o, exp_oe, override_level, tck_model_.owned(),
         dut_->core_o, dut_->core_oe);
  }
  if (dut_->core_i != dut_->pad_i) fail("core_i %05x differs from pad_i %05x", dut_->core_i, dut_->pad_i);
  const bool exp_tdo_oe = tck_model_.tdo_oe && !override_level;
  if (dut_->tdo_oe != exp_tdo_oe)
    fail("tdo_oe=%d, model %d (override %d)", dut_->tdo_oe, exp_tdo_oe, override_level);
}

void Harness::track_tck_levels() {
  const bool owned = tck_model_.owned();
  if (owned != model_owned_) {
    model_owned_ = owned;
    guard_model_.owned(now_, owned);
  }
  if (tck_model_.tlr != model_tlr_) {
    model_tlr_ = tck_model_.tlr;
    guard_model_.tlr(now_, model_tlr_);
  }
}

// An assertion under +verilator+error+limit only counts; $finish from the
// design side ends a run that only the harness may end.
bool Harness::sim_error() const {
  return context_->gotError() || context_->errorCount() > 0 || context_->gotFinish();
}

// The event FIFO's write side is in reset from the clk_sys edge that samples
// rst_sys high to the second tck rising edge after the edge that samples it
// low, that edge included.
bool Harness::wr_rst_certain() const {
  return rst_sampled_prev_ || tck_rises_since_release_ < kWrResetRises;
}

// ---------------------------------------------------------------- event loop

void Harness::step() {
  const bool tck_first = tck_running_ && tck_next_ < clk_next_;
  // Simulated time in picoseconds, so that the design's messages carry it.
  context_->time(tck_first ? tck_next_ : clk_next_);
  if (tck_first) {
    now_ = tck_next_;
    if (tck_level_) {
      tck_fall();
    } else {
      tck_rise();
    }
    return;
  }
  now_ = clk_next_;
  if (clk_level_) {
    clk_fall();
  } else {
    clk_rise();
  }
}

void Harness::clk_fall() {
  clk_level_ = false;
  clk_next_ = now_ + clk_period_ - clk_period_ / 2;
  dut_->clk_sys = 0;
  eval(false);
}

void Harness::clk_rise() {
  clk_level_ = true;
  clk_next_ = now_ + clk_period_ / 2;
  // What this edge samples.
  const bool rst_sampled = dut_->rst_sys;
  const bool cfg_handshake = dut_->s_cfg_valid && dut_->s_cfg_ready;
  const uint32_t cfg_word = dut_->s_cfg_data;
  const bool evt_handshake = dut_->m_evt_valid && dut_->m_evt_ready;
  const uint32_t evt_data = dut_->m_evt_data;
  // evt_arb's output register loads at this edge if it is empty or handed
  // over.
  const bool evt_load = !dut_->m_evt_valid || dut_->m_evt_ready;
  const bool lock_dut = dut_->rootp->vox_scan__DOT__cfg_lock;
  const int lock_expect = guard_model_.cfg_lock_expect();
  if (checks_enabled_ && !rst_sampled && lock_expect >= 0 && lock_dut != (lock_expect == 1))
    fail("cfg_lock=%d, model %d", lock_dut, lock_expect);
  const bool lock_sampled = lock_expect >= 0 ? lock_expect == 1 : lock_dut;
  if (checks_enabled_ && !rst_sampled && !rst_sampled_prev_ &&
      cycle_ >= rst_release_cycle_ + kReadyAfterRelease && cfg_records_outstanding_ == 0 &&
      !(cfg_input_valid_ && cfg_model_.makes_record(cfg_input_word_)) && !dut_->s_cfg_ready) {
    fail("s_cfg_ready low with no config record waiting");
  }
  guard_model_.sample(now_);
  dut_->clk_sys = 1;
  // The pins are compared once the models have taken this edge too.
  eval(false, false);
  ++cycle_;
  std::optional<uint32_t> guard_taken;
  if (evt_load && dut_->m_evt_valid && record_source(dut_->m_evt_data) == kSrcGuard)
    guard_taken = dut_->m_evt_data;
  post_edge(rst_sampled, cfg_handshake, cfg_word, evt_handshake, evt_data, lock_sampled,
            guard_taken);
  if (checks_enabled_) check_pins();
  drive_inputs();
  if (edge_hook_) edge_hook_();
  if (cycle_ > watchdog_cycles_) {
    fail("watchdog: %llu clk_sys cycles", static_cast<unsigned long long>(watchdog_cycles_));
    finish(test_name_.c_str());
  }
}

void Harness::post_edge(bool rst_sampled, bool cfg_handshake, uint32_t cfg_word,
                        bool evt_handshake, uint32_t evt_data, bool lock_sampled,
                        std::optional<uint32_t> guard_taken) {
  // Event sink first: a record taken at the edge that starts a reset still
  // counts as delivered.
  if (evt_handshake) {
    delivered_.push_back(evt_data);
    ++delivered_total_;
    const RecordSource source = record_source(evt_data);
    if (source == kSrcCfg && cfg_records_outstanding_ > 0) --cfg_records_outstanding_;
    if (record_type(evt_data) == kRecTrip) ++trips_seen_;
    if (record_type(evt_data) == kRecRelease) ++releases_seen_;
    if (verbose_) note("record %08x at cycle %llu", evt_data, static_cast<unsigned long long>(cycle_));
    if (checks_enabled_) {
      const std::string error = scoreboard_.receive(evt_data);
      if (!error.empty()) fail("m_evt: %s", error.c_str());
    }
  }
  if (rst_sampled) {
    if (!rst_sampled_prev_ || !any_reset_seen_) scoreboard_.reset_pending();
    any_reset_seen_ = true;
    cfg_model_.reset();
    cfg_input_valid_ = false;
    cfg_records_outstanding_ = 0;
    guard_model_.threshold(now_, cfg_model_.active.threshold);
  } else {
    if (cfg_input_valid_) {
      const bool was_commit = (cfg_input_word_ >> 24) == kCfgCommit;
      const uint32_t count_before = cfg_model_.commit_count;
      // A READ of STATUS or of the stall counter samples the guard in the
      // cycle before this edge; the guard model bounds what it may read.
      const std::optional<RecordMatch> record =
          cfg_model_.apply(cfg_input_word_, lock_sampled, guard_model_.read_view());
      if (record) {
        scoreboard_.expect(*record);
        ++cfg_records_outstanding_;
      }
      if (was_commit && cfg_model_.commit_count != count_before) {
        last_commit_latency_ = cycle_ - cfg_input_cycle_;
        guard_model_.threshold(now_, cfg_model_.active.threshold);
      }
      cfg_input_valid_ = false;
    }
    if (cfg_handshake) {
      cfg_input_valid_ = true;
      cfg_input_word_ = cfg_word;
      cfg_input_cycle_ = cycle_;
      ++cfg_handshakes_;
      last_cfg_handshake_cycle_ = cycle_;
    }
  }
  if (cfg_handshake) {
    // The word leaves the driver whether or not a reset swallowed it.
    if (!cfg_queue_.empty()) cfg_queue_.pop_front();
    cfg_offering_ = false;
  }

  const bool tripped = dut_->guard_tripped;
  const bool override_level = guard_override();
  if (tripped && !prev_tripped_) ++guard_trip_edges_;
  if (!tripped && prev_tripped_) ++guard_release_edges_;
  prev_tripped_ = tripped;
  prev_override_ = override_level;
  GuardModel::EdgeResult result = guard_model_.edge(rst_sampled, tripped, override_level);
  if (checks_enabled_)
    for (const std::string& error : result.errors) fail("guard: %s", error.c_str());
  if (result.record) scoreboard_.expect(*result.record);
  // The slots decide exactly which guard records are dropped and which carry
  // lost; the scoreboard checks the order of what is delivered.
  const GuardRecordSlots::EdgeResult slots = guard_slots_.edge(
      rst_sampled || !checks_enabled_, rst_sampled ? std::nullopt : guard_taken, result.record);
  if (checks_enabled_ && !slots.error.empty()) fail("guard records: %s", slots.error.c_str());
  if (result.stall_trip) {
    const double threshold = cfg_model_.active.threshold;
    last_trip_time_ = now_;
    last_trip_latency_ =
        static_cast<double>(now_ - last_tck_edge_) / static_cast<double>(clk_period_) - threshold;
    last_trip_latency_rise_ =
        static_cast<double>(now_ - last_tck_rise_) / static_cast<double>(clk_period_) - threshold;
    trip_latency_min_ = std::min(trip_latency_min_, last_trip_latency_);
    trip_latency_max_ = std::max(trip_latency_max_, last_trip_latency_);
    trip_latency_rise_min_ = std::min(trip_latency_rise_min_, last_trip_latency_rise_);
    trip_latency_rise_max_ = std::max(trip_latency_rise_max_, last_trip_latency_rise_);
    ++stall_trips_;
    if (verbose_)
      note("stall trip: %.2f cycles after the last tck edge, %.2f after the last rise, minus T",
           last_trip_latency_, last_trip_latency_rise_);
  }
  if (checks_enabled_) check_active_set();

  if (rst_sampled_prev_ && !rst_sampled) {
    rst_release_cycle_ = cycle_;
    tck_rises_since_release_ = 0;
    wr_side_started_ = true;
  }
  rst_sampled_prev_ = rst_sampled;
}

void Harness::check_active_set() {
  const auto* root = dut_->rootp;
  const uint32_t safe_o = root->vox_scan__DOT__safe_o;
  const uint32_t safe_oe = root->vox_scan__DOT__safe_oe;
  const uint32_t threshold = root->vox_scan__DOT__stall_threshold;
  const uint32_t exp_o = mask_of(cfg_model_.active.safe_o);
  const uint32_t exp_oe = mask_of(cfg_model_.active.safe_oe);
  if (safe_o != exp_o || safe_oe != exp_oe || threshold != cfg_model_.active.threshold) {
    fail("active config set safe_o=%04x safe_oe=%04x threshold=%u, model %04x/%04x/%u", safe_o,
         safe_oe, threshold, exp_o, exp_oe, cfg_model_.active.threshold);
  }
}

void Harness::drive_inputs() {
  if (random_inputs_) {
    const uint32_t bits_o = rand32(), bits_oe = rand32(), bits_i = rand32();
    for (int pin = 0; pin < params_.n_bidir; ++pin) {
      core_o_vec_[pin] = (bits_o >> pin) & 1u;
      core_oe_vec_[pin] = (bits_oe >> pin) & 1u;
    }
    for (int pin = 0; pin < params_.n_pads(); ++pin) pad_i_vec_[pin] = (bits_i >> pin) & 1u;
    dut_->core_o = mask_of(core_o_vec_);
    dut_->core_oe = mask_of(core_oe_vec_);
    dut_->pad_i = mask_of(pad_i_vec_);
  }
  dut_->rst_sys = rst_request_;
  if (!cfg_offering_ && !cfg_queue_.empty() && !chance(cfg_gap_probability_)) {
    cfg_offering_ = true;
  }
  dut_->s_cfg_valid = cfg_offering_;
  dut_->s_cfg_data = cfg_offering_ ? cfg_queue_.front() : rand32();
  switch (ready_mode_) {
    case kReadyAlways: dut_->m_evt_ready = 1; break;
    case kReadyNever: dut_->m_evt_ready = 0; break;
    case kReadyRandom: dut_->m_evt_ready = chance(ready_probability_); break;
  }
  eval(false);
}

void Harness::set_inputs(uint32_t core_o, uint32_t core_oe, uint32_t pad_i) {
  random_inputs_ = false;
  for (int pin = 0; pin < params_.n_bidir; ++pin) {
    core_o_vec_[pin] = (core_o >> pin) & 1u;
    core_oe_vec_[pin] = (core_oe >> pin) & 1u;
  }
  for (int pin = 0; pin < params_.n_pads(); ++pin) pad_i_vec_[pin] = (pad_i >> pin) & 1u;
  dut_->core_o = mask_of(core_o_vec_);
  dut_->core_oe = mask_of(core_oe_vec_);
  dut_->pad_i = mask_of(pad_i_vec_);
  eval(false);
}

// ---------------------------------------------------------------- tck

void Harness::set_tck_period(uint64_t period_ps, uint64_t jitter_ps) {
  tck_period_ = std::max<uint64_t>(period_ps, 2);
  tck_jitter_ = jitter_ps;
}

void Harness::set_tck_cycles(double clk_cycles, double jitter_cycles) {
  set_tck_period(static_cast<uint64_t>(clk_cycles * static_cast<double>(clk_period_)),
                 static_cast<uint64_t>(jitter_cycles * static_cast<double>(clk_period_)));
}

void Harness::resume_tck_at(uint64_t time_ps) {
  resume_at_ = time_ps;
  if (tck_running_) fail("resume_tck_at() while tck is running");
}

void Harness::drive_bit() {
  current_bit_ = tap_queue_.front();
  dut_->tms = current_bit_.tms;
  dut_->tdi = current_bit_.tdi;
  bit_driven_ = true;
  eval(false);
}

void Harness::kick_tck() {
  if (tck_running_ || tap_queue_.empty()) return;
  tck_running_ = true;
  if (!tck_level_) drive_bit();
  tck_next_ = avoid_clk_edge(std::max(now_ + tck_half(tck_level_), resume_at_));
}

void Harness::tck_rise() {
  tck_level_ = true;
  last_tck_edge_ = now_;
  last_tck_rise_ = now_;
  tdo_log_.push_back(dut_->tdo);
  std::vector<uint32_t> records;
  const bool activity_before = tck_model_.activity;
  // evt_src's trst flag as this edge sees it: trst_n low since the last rise.
  const bool trst_seen = tck_model_.trst_flag;
  tck_model_.rise(current_bit_.tms, current_bit_.tdi, core_o_vec_, core_oe_vec_, pad_i_vec_,
                  dut_->guard_tripped, &records);
  if (tck_model_.activity != activity_before) guard_model_.activity(now_);
  ++tck_rises_since_release_;
  // Lost rule (spec, Events): a TCK event while the event FIFO's write side
  // is in reset is refused (wr_full reads 1) and the next TCK record written
  // carries lost = 1. An edge in that reset that sees trst_n asserted since
  // the previous edge resets the whole event path: it clears the report of
  // every word refused so far, and its own event (the entry trst_n made) is
  // not reported. An event after rst_sys rose but before an edge sampled it
  // is written into a FIFO that the reset then clears (reset_pending()
  // makes it optional). Before the power-up reset is first released, the
  // two-state simulation may not yet have set the write side's reset (see
  // start()), so an event there may or may not be refused: optional.
  const bool in_wr_reset = wr_side_started_ && wr_rst_certain();
  if (in_wr_reset && trst_seen) scoreboard_.clear_refused(kSrcTck);
  for (uint32_t record : records) {
    if (!wr_side_started_ || (in_wr_reset && trst_seen)) {
      scoreboard_.expect(record, true);
    } else if (in_wr_reset) {
      scoreboard_.expect_refused(record);
      ++tck_refused_;
    } else {
      scoreboard_.expect(record);
    }
  }
  dut_->tck = 1;
  eval(false);
  track_tck_levels();
  if (checks_enabled_ && dut_tap_state() != tck_model_.state)
    fail("TAP state %s, model %s", tap_state_name(dut_tap_state()), tap_state_name(tck_model_.state));
  if (!tap_queue_.empty()) tap_queue_.pop_front();
  bit_driven_ = false;
  if (!tap_queue_.empty() || !stop_high_) {
    tck_next_ = avoid_clk_edge(now_ + tck_half(true));
  } else {
    tck_running_ = false;
  }
}

void Harness::tck_fall() {
  tck_level_ = false;
  last_tck_edge_ = now_;
  if (!trst_asserted_) tck_model_.fall();
  dut_->tck = 0;
  eval(true);
  track_tck_levels();
  if (checks_enabled_) {
    if (tck_model_.tdo_oe) ++tdo_checks_;
    if (tck_model_.tdo_oe && dut_->tdo != tck_model_.tdo)
      fail("tdo=%d in %s, model %d", dut_->tdo, tap_state_name(tck_model_.state), tck_model_.tdo);
    if (dut_ir_value() != tck_model_.ir_value)
      fail("IR latch %02x, model %02x", dut_ir_value(), tck_model_.ir_value);
  }
  if (!tap_queue_.empty()) {
    drive_bit();
    tck_next_ = avoid_clk_edge(now_ + tck_half(false));
  } else {
    tck_running_ = false;
  }
}

void Harness::set_trst(bool asserted) {
  trst_asserted_ = asserted;
  const bool activity_before = tck_model_.activity;
  tck_model_.set_trst(asserted);
  if (asserted) {
    if (activity_before) guard_model_.activity(now_);
    planned_ = kTestLogicReset;
    for (const TapBit& bit : tap_queue_) planned_ = tap_next(planned_, bit.tms);
  }
  dut_->trst_n = asserted ? 0 : 1;
  eval(true);
  track_tck_levels();
}

// ---------------------------------------------------------------- TAP driver

void Harness::queue_bit(bool tms, bool tdi) {
  tap_queue_.push_back({tms, tdi});
  ++bits_total_;
  planned_ = tap_next(planned_, tms);
  kick_tck();
}

void Harness::goto_state(TapState target) {
  if (planned_ == target) return;
  // Breadth-first search over the next-state function.
  int prev[16];
  bool via_tms[16];
  bool seen[16] = {false};
  std::queue<int> frontier;
  frontier.push(planned_);
  seen[planned_] = true;
  while (!frontier.empty() && !seen[target]) {
    const int state = frontier.front();
    frontier.pop();
    for (int tms = 0; tms < 2; ++tms) {
      const int next = tap_next(static_cast<TapState>(state), tms != 0);
      if (seen[next]) continue;
      seen[next] = true;
      prev[next] = state;
      via_tms[next] = tms != 0;
      frontier.push(next);
    }
  }
  std::vector<bool> path;
  for (int state = target; state != planned_; state = prev[state]) path.push_back(via_tms[state]);
  for (auto it = path.rbegin(); it != path.rend(); ++it) queue_bit(*it, false);
}

size_t Harness::ir_scan(uint32_t value, TapState end) {
  goto_state(kSelectIr);
  queue_bit(false, false);  // Capture-IR
  queue_bit(false, false);  // Shift-IR
  const size_t first = bits_total_;
  for (int bit = 0; bit < params_.ir_len; ++bit)
    queue_bit(bit == params_.ir_len - 1, (value >> bit) & 1u);
  goto_state(end);
  return first;
}

size_t Harness::dr_scan(const std::vector<uint8_t>& bits, TapState end) {
  if (bits.empty()) fail("dr_scan() needs at least one bit");
  goto_state(kSelectDr);
  queue_bit(false, false);  // Capture-DR
  queue_bit(false, false);  // Shift-DR
  const size_t first = bits_total_;
  for (size_t bit = 0; bit < bits.size(); ++bit) queue_bit(bit + 1 == bits.size(), bits[bit] != 0);
  goto_state(end);
  return first;
}

void Harness::tms_reset(int ones) {
  for (int idx = 0; idx < ones; ++idx) queue_bit(true, false);
}

std::vector<uint8_t> Harness::tdo_bits(size_t first, size_t count) const {
  std::vector<uint8_t> bits;
  for (size_t idx = first; idx < first + count; ++idx)
    bits.push_back(idx < tdo_log_.size() ? tdo_log_[idx] : 0);
  if (first + count > tdo_log_.size())
    const_cast<Harness*>(this)->fail("tdo_bits() asked for bits that have not run yet");
  return bits;
}

uint32_t Harness::tdo_word(size_t first, size_t count) const {
  const std::vector<uint8_t> bits = tdo_bits(first, count);
  uint32_t word = 0;
  for (size_t idx = 0; idx < bits.size() && idx < 32; ++idx)
    if (bits[idx]) word |= 1u << idx;
  return word;
}

// ---------------------------------------------------------------- run control

void Harness::run_cycles(uint64_t cycles) {
  const uint64_t target = cycle_ + cycles;
  while (cycle_ < target) step();
}

bool Harness::run_until(const std::function<bool()>& pred, uint64_t max_cycles) {
  const uint64_t limit = cycle_ + max_cycles;
  while (cycle_ < limit) {
    const uint64_t before = cycle_;
    step();
    if (cycle_ != before && pred()) return true;
  }
  return false;
}

void Harness::tap_run(uint64_t max_cycles) {
  if (max_cycles == 0) {
    const uint64_t per_bit = tck_period_ / clk_period_ + 2 + tck_jitter_ / clk_period_;
    max_cycles = (tap_queue_.size() + 2) * per_bit * 2 + (resume_at_ > now_ ? (resume_at_ - now_) / clk_period_ : 0) + 100;
  }
  if (!run_until([this] { return tap_queue_.empty() && !tck_running_; }, max_cycles))
    fail("tap_run: TAP queue not done after %llu cycles", static_cast<unsigned long long>(max_cycles));
}

void Harness::start() {
  dut_->tck = 0;
  dut_->tms = 1;
  dut_->tdi = 0;
  dut_->trst_n = 1;
  dut_->clk_sys = 0;
  dut_->rst_sys = 1;
  dut_->s_cfg_valid = 0;
  dut_->s_cfg_data = 0;
  dut_->m_evt_ready = 1;
  dut_->core_o = 0;
  dut_->core_oe = 0;
  dut_->pad_i = 0;
  dut_->eval();
  rst_request_ = true;
  trst_asserted_ = false;
  set_trst(true);
  const uint64_t period = tck_period_;
  const bool stop_high = stop_high_;
  set_tck_period(8 * clk_period_);
  stop_high_ = false;
  run_cycles(kSettleEdges);
  checks_enabled_ = true;
  run_cycles(kPowerUpCycles - kSettleEdges);
  // tck runs under both resets: the FIFO write side and the reset
  // synchronizer in front of it take their asynchronous reset on a tck edge
  // in a two-state simulator when the reset input powered up already high.
  tms_reset(kPowerUpTckCycles);
  tap_run();
  run_cycles(kReleaseHoldCycles);
  set_trst(false);
  run_cycles(kReleaseHoldCycles);
  rst_request_ = false;
  run_cycles(kReleaseHoldCycles);
  set_tck_period(period, tck_jitter_);
  stop_high_ = stop_high;
}

// ---------------------------------------------------------------- config and events

bool Harness::cfg_idle() const { return cfg_queue_.empty() && !cfg_offering_ && !cfg_input_valid_; }

bool Harness::cfg_wait(uint64_t max_cycles) {
  if (run_until([this] { return cfg_idle() && cfg_records_outstanding_ == 0; }, max_cycles))
    return true;
  fail("cfg_wait: config words not taken or records not delivered after %llu cycles",
       static_cast<unsigned long long>(max_cycles));
  return false;
}

bool Harness::commit_threshold(uint32_t threshold) {
  cfg_send(cfg_word(kCfgThreshold, threshold));
  cfg_send(cfg_word(kCfgCommit, 0));
  if (!cfg_wait()) return false;
  return cfg_model_.active.threshold == threshold;
}

bool Harness::commit_safe_set(const std::vector<uint8_t>& safe_o,
                              const std::vector<uint8_t>& safe_oe) {
  for (int bank = 0; bank < params_.n_banks(); ++bank) {
    cfg_send(cfg_word(kCfgSafeOBase + bank, cfg_model_.bank_bits(safe_o, bank)));
    cfg_send(cfg_word(kCfgSafeOeBase + bank, cfg_model_.bank_bits(safe_oe, bank)));
  }
  cfg_send(cfg_word(kCfgCommit, 0));
  if (!cfg_wait()) return false;
  return cfg_model_.active.safe_o == safe_o && cfg_model_.active.safe_oe == safe_oe;
}

bool Harness::drain(uint64_t max_cycles) {
  const ReadyMode mode = ready_mode_;
  ready_mode_ = kReadyAlways;
  uint64_t quiet = 0;
  const bool done = run_until(
      [this, &quiet] {
        const bool idle = cfg_idle() && cfg_records_outstanding_ == 0 && !dut_->m_evt_valid &&
                          scoreboard_.pending_mandatory(kSrcTck) == 0 &&
                          scoreboard_.pending_mandatory(kSrcGuard) == 0 &&
                          scoreboard_.pending_mandatory(kSrcCfg) == 0;
        quiet = idle ? quiet + 1 : 0;
        return quiet >= kQuietCycles;
      },
      max_cycles);
  ready_mode_ = mode;
  if (!done) {
    fail("drain: event path not quiet after %llu cycles; missing TCK %s, guard %s, config %s",
         static_cast<unsigned long long>(max_cycles), scoreboard_.describe_front(kSrcTck).c_str(),
         scoreboard_.describe_front(kSrcGuard).c_str(), scoreboard_.describe_front(kSrcCfg).c_str());
  }
  return done;
}

std::vector<uint32_t> Harness::take_delivered() {
  std::vector<uint32_t> records;
  records.swap(delivered_);
  return records;
}

}  // namespace vox
