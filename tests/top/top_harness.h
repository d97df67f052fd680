// Top-level Verilator harness of vox_scan: clk_sys and tck as independent
// clocks in a picosecond event loop, a bit-banged TAP driver, an s_cfg driver,
// an m_evt sink with back-pressure, random core and pad inputs, and a
// comparison of the pins, TDO and the event stream with the reference model.
#pragma once
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "Vvox_scan.h"
#include "cfg_model.h"
#include "guard_model.h"
#include "scoreboard.h"
#include "tck_model.h"
#include "verilated.h"
#include "vox_params.h"

namespace vox {

// Plusargs: +seed=N (random stream), +watchdog=CYCLES (default 40,000,000
// clk_sys cycles), +verbose. Verilator's own +verilator+... arguments are
// passed to the simulation context.
class Harness {
 public:
  enum ReadyMode { kReadyAlways, kReadyNever, kReadyRandom };
  // clk_sys at 400 MHz; simulated time is in picoseconds.
  static constexpr uint64_t kClkSysPeriodPs = 2500;

  Harness(int argc, char** argv);
  ~Harness();

  // ---- run control
  // Power-up: trst_n and rst_sys asserted with clk_sys and a few TMS = 1 tck
  // cycles running (the FIFO write side resets on a tck edge), then trst_n
  // and rst_sys released; returns with the TAP in Test-Logic-Reset, tck
  // stopped low and every check armed.
  void start();
  void run_cycles(uint64_t cycles);
  // Runs until pred() holds (checked after every clk_sys rising edge) or the
  // limit passes; returns false on time-out (the caller decides if that
  // fails).
  bool run_until(const std::function<bool()>& pred, uint64_t max_cycles);
  // Runs until the TAP queue is empty and tck has stopped. max_cycles = 0
  // picks a limit from the queue length and the tck period; a time-out fails.
  void tap_run(uint64_t max_cycles = 0);
  uint64_t cycle() const { return cycle_; }
  uint64_t now() const { return now_; }
  uint64_t clk_period() const { return clk_period_; }
  uint64_t next_clk_rise() const;
  // Called after every clk_sys rising edge, once the edge's checks are done.
  void set_edge_hook(std::function<void()> hook) { edge_hook_ = std::move(hook); }

  // ---- TCK generator
  // Period between rising edges; each half gets an independent jitter in
  // [-jitter/2, +jitter/2]. Default 20,000 ps (8 clk_sys cycles).
  void set_tck_period(uint64_t period_ps, uint64_t jitter_ps = 0);
  void set_tck_cycles(double clk_cycles, double jitter_cycles = 0);
  uint64_t tck_period() const { return tck_period_; }
  // Level tck rests at when the queue runs dry.
  void set_stop_high(bool high) { stop_high_ = high; }
  bool tck_running() const { return tck_running_; }
  bool tck_level() const { return tck_level_; }
  // The next tck edge of a stopped tck comes no earlier than time_ps.
  void resume_tck_at(uint64_t time_ps);
  uint64_t last_tck_edge() const { return last_tck_edge_; }
  uint64_t last_tck_rise() const { return last_tck_rise_; }

  // ---- TAP driver (one queued bit is one tck cycle: TMS/TDI set while tck
  // is low, sampled on the rising edge)
  void queue_bit(bool tms, bool tdi);
  // Shortest TMS path from the planned state (no bits when already there).
  void goto_state(TapState target);
  // IR scan from any state through Shift-IR and Update-IR to end; returns
  // the log index of the first shifted bit.
  size_t ir_scan(uint32_t value, TapState end = kRunIdle);
  // DR scan, bits[0] first (nearest TDO); returns the log index of the
  // first shifted bit.
  size_t dr_scan(const std::vector<uint8_t>& bits, TapState end = kRunIdle);
  // TDO as the driver sampled it at each bit's rising edge (valid once the
  // bit has run).
  std::vector<uint8_t> tdo_bits(size_t first, size_t count) const;
  uint32_t tdo_word(size_t first, size_t count) const;
  size_t bits_queued_total() const { return bits_total_; }
  void tms_reset(int ones = 5);  // TMS = 1 clocks
  TapState planned_state() const { return planned_; }
  // trst_n: asserted takes effect at once (asynchronous); the planned state
  // becomes Test-Logic-Reset and the queue is kept.
  void set_trst(bool asserted);

  // ---- clk_sys side stimulus
  void set_rst_sys(bool asserted) { rst_request_ = asserted; }
  void cfg_send(uint32_t word) { cfg_queue_.push_back(word); }
  bool cfg_idle() const;  // nothing queued, taken or waiting to be applied
  bool cfg_wait(uint64_t max_cycles = 2000);
  void set_ready(ReadyMode mode, double probability = 0.5) {
    ready_mode_ = mode;
    ready_probability_ = probability;
  }
  void set_cfg_gap_probability(double probability) { cfg_gap_probability_ = probability; }
  // Sink ready and the event path quiet: every mandatory expected record
  // delivered. Fails (and returns false) on a time-out or on a record that
  // is still missing; a record dropped with no later record of its source
  // yet counts as missing, so end a test that drops with a record-making
  // TAP operation (for example tms_reset()).
  bool drain(uint64_t max_cycles = 4000);
  // Commits a threshold and waits for the COMMIT record; returns success.
  bool commit_threshold(uint32_t threshold);
  // Writes every safe_o/safe_oe bank and commits; returns success.
  bool commit_safe_set(const std::vector<uint8_t>& safe_o, const std::vector<uint8_t>& safe_oe);

  // ---- observation
  bool guard_tripped() const { return dut_->guard_tripped; }
  bool guard_override() const;
  bool pins_owned() const { return tck_model_.owned(); }
  uint32_t pad_o() const { return dut_->pad_o; }
  uint32_t pad_oe() const { return dut_->pad_oe; }
  uint32_t core_o() const { return dut_->core_o; }
  uint32_t core_oe() const { return dut_->core_oe; }
  bool tdo_oe() const { return dut_->tdo_oe; }
  bool tdo() const { return dut_->tdo; }
  uint32_t pad_i() const { return dut_->pad_i; }
  uint32_t core_i() const { return dut_->core_i; }
  // TDO bits compared with the model at tck falling edges so far.
  uint64_t tdo_checks() const { return tdo_checks_; }
  TapState dut_tap_state() const;
  uint32_t dut_ir_value() const;
  // The guard's stall counter, to time stimulus to a cycle (never an
  // expected value).
  uint32_t dut_stall_count() const;
  uint32_t mask_of(const std::vector<uint8_t>& bits) const;
  // The model's expected pins under the current override and active set.
  uint32_t expected_safe_o() const { return mask_of(cfg_model_.active.safe_o); }
  uint32_t expected_safe_oe() const { return mask_of(cfg_model_.active.safe_oe); }
  const TckModel& tck_model() const { return tck_model_; }
  const CfgModel& cfg_model() const { return cfg_model_; }
  const GuardModel& guard_model() const { return guard_model_; }
  // For tck faster than f_clk_sys / 4 only: early trips are counted by the
  // guard model instead of failed (spec: Latency budget, Aliasing).
  void allow_early_trips(bool allow) { guard_model_.allow_early_trips(allow); }
  const GuardRecordSlots& guard_slots() const { return guard_slots_; }
  Scoreboard& scoreboard() { return scoreboard_; }
  // TCK records the model saw refused by the event FIFO's write-side reset.
  uint64_t tck_refused() const { return tck_refused_; }
  const VoxParams& params() const { return params_; }
  // Delivered records since the last call.
  std::vector<uint32_t> take_delivered();
  const std::vector<uint32_t>& delivered() const { return delivered_; }
  uint64_t delivered_total() const { return delivered_total_; }
  int trips_seen() const { return trips_seen_; }  // TRIP records delivered
  int releases_seen() const { return releases_seen_; }
  uint64_t last_trip_time() const { return last_trip_time_; }
  // Trip edge minus the last tck edge (either kind), in clk_sys cycles,
  // minus the active threshold.
  double last_trip_latency() const { return last_trip_latency_; }
  // The same from the last tck rising edge.
  double last_trip_latency_from_rise() const { return last_trip_latency_rise_; }
  uint64_t last_commit_latency() const { return last_commit_latency_; }
  uint64_t cfg_handshakes() const { return cfg_handshakes_; }
  uint64_t last_cfg_handshake_cycle() const { return last_cfg_handshake_cycle_; }
  // Guard trips and releases as the design's guard_tripped showed them.
  int guard_trip_edges() const { return guard_trip_edges_; }
  int guard_release_edges() const { return guard_release_edges_; }

  // ---- random
  uint32_t rand32() { return static_cast<uint32_t>(rng_()); }
  uint32_t rand_below(uint32_t bound) { return bound ? rand32() % bound : 0; }
  bool chance(double probability) { return uniform_(rng_) < probability; }
  // Random core_o/core_oe/pad_i every clk_sys cycle (default on); off holds
  // the last values.
  void set_random_inputs(bool enable) { random_inputs_ = enable; }
  // Holds core_o, core_oe and pad_i at these values from now on (random
  // inputs off); pin 0 in bit 0.
  void set_inputs(uint32_t core_o, uint32_t core_oe, uint32_t pad_i);

  // ---- results
  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  // Prints "FIGURE name value=... target=..." and fails when !met.
  void figure(const char* name, double value, const char* target, bool met);
  int errors() const { return errors_; }
  // Prints PASS <name> when no check failed (exit 0), else FAIL (exit 1).
  [[noreturn]] void finish(const char* test_name);
  const std::string& test_name() const { return test_name_; }
  uint32_t seed() const { return seed_; }
  // Stall-trip latency figures over the run (see last_trip_latency()).
  double trip_latency_min() const { return trip_latency_min_; }
  double trip_latency_max() const { return trip_latency_max_; }
  int stall_trips() const { return stall_trips_; }
  double trip_latency_rise_min() const { return trip_latency_rise_min_; }
  double trip_latency_rise_max() const { return trip_latency_rise_max_; }

 private:
  struct TapBit {
    bool tms;
    bool tdi;
  };

  void step();
  void clk_rise();
  void clk_fall();
  void tck_rise();
  void tck_fall();
  void kick_tck();
  void drive_bit();
  void eval(bool tdo_may_change, bool check_now = true);
  void check_pins();
  void track_tck_levels();
  void post_edge(bool rst_sampled, bool cfg_handshake, uint32_t cfg_word, bool evt_handshake,
                 uint32_t evt_data, bool lock_sampled, std::optional<uint32_t> guard_taken);
  void check_active_set();
  void drive_inputs();
  uint64_t tck_half(bool high);
  uint64_t avoid_clk_edge(uint64_t time) const;
  bool wr_rst_certain() const;
  bool sim_error() const;
  std::string where() const;

  VoxParams params_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vvox_scan> dut_;
  TckModel tck_model_;
  CfgModel cfg_model_;
  GuardModel guard_model_;
  GuardRecordSlots guard_slots_;
  Scoreboard scoreboard_;
  std::function<void()> edge_hook_;

  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  uint32_t seed_ = 1;
  std::string test_name_;
  int errors_ = 0;
  int fail_lines_ = 0;
  bool verbose_ = false;
  bool sim_error_reported_ = false;

  // Time.
  uint64_t now_ = 0;
  uint64_t clk_period_ = kClkSysPeriodPs;
  uint64_t clk_next_ = 0;
  bool clk_level_ = false;
  uint64_t cycle_ = 0;
  uint64_t watchdog_cycles_ = 40000000;

  // TCK.
  uint64_t tck_period_ = 20000;
  uint64_t tck_jitter_ = 0;
  bool tck_running_ = false;
  bool tck_level_ = false;
  bool stop_high_ = false;
  uint64_t tck_next_ = 0;
  uint64_t resume_at_ = 0;
  uint64_t last_tck_edge_ = 0;
  uint64_t last_tck_rise_ = 0;
  std::deque<TapBit> tap_queue_;
  TapBit current_bit_ = {true, false};
  bool bit_driven_ = false;
  TapState planned_ = kTestLogicReset;
  std::vector<uint8_t> tdo_log_;
  size_t bits_total_ = 0;
  bool model_owned_ = false;
  bool model_tlr_ = true;
  bool trst_asserted_ = true;

  // Inputs.
  bool random_inputs_ = true;
  std::vector<uint8_t> core_o_vec_;
  std::vector<uint8_t> core_oe_vec_;
  std::vector<uint8_t> pad_i_vec_;
  bool rst_request_ = true;

  // Checks.
  bool checks_enabled_ = false;
  bool last_tdo_ = false;
  uint64_t tdo_checks_ = 0;
  bool prev_override_ = false;
  bool prev_tripped_ = false;
  int guard_trip_edges_ = 0;
  int guard_release_edges_ = 0;

  // Reset windows of the event path.
  bool rst_sampled_prev_ = true;
  uint64_t rst_release_cycle_ = 0;
  uint64_t tck_rises_since_release_ = 0;
  bool any_reset_seen_ = false;
  // The power-up reset has been released once.
  bool wr_side_started_ = false;
  uint64_t tck_refused_ = 0;

  // Config driver and pipeline.
  std::deque<uint32_t> cfg_queue_;
  bool cfg_input_valid_ = false;
  uint32_t cfg_input_word_ = 0;
  uint64_t cfg_input_cycle_ = 0;
  double cfg_gap_probability_ = 0.0;
  bool cfg_offering_ = false;
  uint64_t cfg_handshakes_ = 0;
  uint64_t last_cfg_handshake_cycle_ = 0;
  uint64_t last_commit_latency_ = 0;
  int cfg_records_outstanding_ = 0;

  // Event sink.
  ReadyMode ready_mode_ = kReadyAlways;
  double ready_probability_ = 0.5;
  std::vector<uint32_t> delivered_;
  uint64_t delivered_total_ = 0;

  // Guard observations.
  int trips_seen_ = 0;
  int releases_seen_ = 0;
  int stall_trips_ = 0;
  uint64_t last_trip_time_ = 0;
  double last_trip_latency_ = 0;
  double last_trip_latency_rise_ = 0;
  double trip_latency_min_ = 1e18;
  double trip_latency_max_ = -1e18;
  double trip_latency_rise_min_ = 1e18;
  double trip_latency_rise_max_ = -1e18;
};

}  // namespace vox
