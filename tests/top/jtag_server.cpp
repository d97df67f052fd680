// JTAG harness around the vox_scan top level; it drives ports only. Server mode
// serves OpenOCD's remote_bitbang protocol on a Unix-domain socket; script mode
// runs a TMS/TDI sequence from tests/cases and writes the reference state and
// scan-out sequences for the sigrok decoder cross-check. Both compare the TAP
// state, tdo and tdo_oe with tests/model/tap_model.h after every tck edge.
#include <poll.h>
#include <sys/socket.h>
#include <sys/stat.h>
#include <sys/un.h>
#include <unistd.h>

#include <cerrno>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vvox_scan.h"
#include "Vvox_scan___024root.h"
#include "tap_model.h"
#include "verilated.h"
#include "vox_params.h"

namespace {

// clk_sys at 400 MHz; simulated time is in picoseconds.
constexpr uint64_t kClkSysHalfPs = 1250;
// trst_n and rst_sys are each held this long at power-up (the spec asks for
// at least 4 clk_sys cycles).
constexpr int kPowerUpResetCycles = 8;
// TCK cycles (TMS = 1) run while both resets are asserted. In silicon an
// asynchronous reset acts on its level; in a two-state simulation a flop whose
// reset input powers up already asserted sees no reset edge and is reset only
// by its next clock edge. The FIFO write side takes rst_sys through a flop and
// a reset synchronizer on tck, so it needs tck edges under reset to leave its
// random initial state. Five TMS = 1 clocks also bring the sigrok decoder,
// which starts in Run-Test/Idle and ignores TRST, to Test-Logic-Reset.
constexpr int kPowerUpTckCycles = 5;
// Fixed clock ratio in server mode: every remote_bitbang write is half a TCK
// period of 4 clk_sys cycles, so OpenOCD's two writes a bit give 8 cycles, the
// spec's 400 MHz / 50 MHz. Reads and blinks take no time; a reset command is
// held 4 cycles, the spec's minimum for trst_n and rst_sys.
constexpr int kClkSysCyclesPerWrite = 4;
constexpr int kClkSysCyclesPerReset = 4;
// Optional remote_bitbang sleeps: 'z' is 1 us, 'Z' is 1 ms of clk_sys with
// the TAP pins held.
constexpr int kClkSysCyclesPerMicrosecond = 400;
constexpr int kClkSysCyclesPerMillisecond = 400000;
// Script mode default: half a TCK period in clk_sys cycles (50 MHz at 400 MHz).
constexpr int kDefaultTckHalfCycles = 4;
// f_tck <= f_clk_sys / 4.
constexpr int kMinTckHalfCycles = 2;
constexpr int kMinSysResetCycles = 4;
constexpr int kTransitionCount = 32;
constexpr int kMaxReportedErrors = 20;
constexpr uint64_t kDefaultMaxCommands = 1000000;
constexpr int kDefaultMaxSeconds = 60;
// Cycle watchdog for script mode, in tck rising edges.
constexpr uint64_t kMaxScriptCycles = 1000000;

// IR length and pin counts of the build's parameter set (tests/top/params.mk);
// the Verilated top must have been built with the same set (its parameters
// are public through tests/top/jtag_server.vlt).
constexpr int kIrLen = static_cast<int>(VOX_IR_LEN);
constexpr uint64_t kCoreMask = (1ull << VOX_N_BIDIR) - 1;
constexpr uint64_t kPadMask = (1ull << (VOX_N_BIDIR + VOX_N_IN)) - 1;
static_assert(Vvox_scan___024root::vox_scan__DOT__IR_LEN == VOX_IR_LEN, "IR_LEN differs");
static_assert(Vvox_scan___024root::vox_scan__DOT__N_BIDIR == VOX_N_BIDIR, "N_BIDIR differs");
static_assert(Vvox_scan___024root::vox_scan__DOT__N_IN == VOX_N_IN, "N_IN differs");
static_assert(Vvox_scan___024root::vox_scan__DOT__IDCODE == VOX_IDCODE, "IDCODE differs");
static_assert(Vvox_scan___024root::vox_scan__DOT__IDCODE_OP == VOX_IDCODE_OP,
              "IDCODE_OP differs");
static_assert(VOX_N_BIDIR + VOX_N_IN <= 32, "the server drives at most 32 pins");

bool in_shift(vox::TapState state) { return state == vox::kShiftDr || state == vox::kShiftIr; }

// Minimal VCD writer for the five TAP pins.
class VcdWriter {
 public:
  bool open(const std::string& path) {
    out_.open(path);
    if (!out_) return false;
    out_ << "$version vox_scan jtag_server $end\n"
         << "$timescale 10ps $end\n"
         << "$scope module vox_scan $end\n";
    for (int idx = 0; idx < kPins; ++idx)
      out_ << "$var wire 1 " << kCodes[idx] << " " << kNames[idx] << " $end\n";
    out_ << "$upscope $end\n$enddefinitions $end\n";
    return true;
  }
  // Records the pin values at time_ps; writes only the pins that changed.
  void sample(uint64_t time_ps, const int (&values)[5]) {
    if (!out_.is_open()) return;
    bool header_written = false;
    for (int idx = 0; idx < kPins; ++idx) {
      if (started_ && values[idx] == last_[idx]) continue;
      if (!header_written) {
        out_ << "#" << time_ps / kPsPerUnit << "\n";
        if (!started_) out_ << "$dumpvars\n";
        header_written = true;
      }
      out_ << values[idx] << kCodes[idx] << "\n";
      last_[idx] = values[idx];
    }
    if (!started_ && header_written) out_ << "$end\n";
    started_ = true;
  }
  bool finish(uint64_t time_ps) {
    if (!out_.is_open()) return true;
    out_ << "#" << time_ps / kPsPerUnit << "\n";
    out_.close();
    return !out_.fail();
  }

 private:
  static constexpr int kPins = 5;
  // Every pin change falls on a clk_sys half period (1250 ps).
  static constexpr uint64_t kPsPerUnit = 10;
  static constexpr const char* kNames[kPins] = {"tck", "tms", "tdi", "tdo", "trst_n"};
  static constexpr char kCodes[kPins] = {'!', '"', '#', '$', '%'};
  std::ofstream out_;
  int last_[kPins] = {0, 0, 0, 0, 0};
  bool started_ = false;
};

// The design under test with both clocks, the reference TAP state and the
// per-edge checks.
class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed)
      : context_(context), top_(new Vvox_scan{context, "vox_scan"}), rng_(seed) {}

  ~Bench() { top_->final(); }

  void attach_vcd(VcdWriter* vcd) { vcd_ = vcd; }

  // Power-up: both resets asserted with clk_sys running, tck clocked under
  // them, then trst_n and rst_sys released in turn. trst_n is high for one
  // evaluation at time 0 so that its assertion is an edge.
  void power_up() {
    top_->tck = 0;
    top_->tms = 1;
    top_->tdi = 0;
    top_->trst_n = 1;
    top_->clk_sys = 0;
    top_->rst_sys = 1;
    top_->core_o = rng_() & kCoreMask;
    top_->core_oe = rng_() & kCoreMask;
    top_->pad_i = rng_() & kPadMask;
    top_->s_cfg_valid = 0;
    top_->s_cfg_data = 0;
    top_->m_evt_ready = 1;
    top_->eval();
    set_trst(true);
    run_clk_sys(kPowerUpResetCycles);
    for (int cycle = 0; cycle < kPowerUpTckCycles; ++cycle) {
      set_pins(1, 1, 0);
      run_clk_sys(kDefaultTckHalfCycles);
      set_pins(0, 1, 0);
      run_clk_sys(kDefaultTckHalfCycles);
    }
    set_trst(false);
    run_clk_sys(kPowerUpResetCycles);
    set_sys_reset(false);
    run_clk_sys(kPowerUpResetCycles);
    check_state("after power-up reset");
  }

  // Applies new TAP pin values; a tck rising edge advances the model, a
  // falling edge retimes the expected tdo_oe.
  void set_pins(int tck, int tms, int tdi) {
    const int old_tck = top_->tck;
    top_->tms = tms;
    top_->tdi = tdi;
    top_->tck = tck;
    eval_and_record();
    if (!old_tck && tck) {
      const vox::TapState before = model_state_;
      // trst_n low holds the controller in Test-Logic-Reset.
      model_state_ = trst_asserted_ ? vox::kTestLogicReset : vox::tap_next(before, tms != 0);
      if (!trst_asserted_) record_transition(before, tms != 0);
      edge_states_.push_back(model_state_);
      ++rising_edges_;
      check_state("after tck rising edge");
      check_tdo_oe("after tck rising edge");
    } else if (old_tck && !tck) {
      expected_tdo_oe_ = !trst_asserted_ && in_shift(model_state_);
      check_state("after tck falling edge");
      check_tdo_oe("after tck falling edge");
    }
  }

  void set_trst(bool asserted) {
    trst_asserted_ = asserted;
    top_->trst_n = asserted ? 0 : 1;
    eval_and_record();
    if (asserted) {
      model_state_ = vox::kTestLogicReset;
      expected_tdo_oe_ = false;
      check_state("with trst_n asserted");
      check_tdo_oe("with trst_n asserted");
      if (top_->tdo != 0) error("tdo is 1 with trst_n asserted; the spec's reset value is 0");
    }
  }

  void set_sys_reset(bool asserted) {
    top_->rst_sys = asserted ? 1 : 0;
    eval_and_record();
  }

  void run_clk_sys(int cycles) {
    for (int cycle = 0; cycle < cycles; ++cycle) {
      advance(kClkSysHalfPs);
      top_->clk_sys = 1;
      eval_and_record();
      advance(kClkSysHalfPs);
      top_->clk_sys = 0;
      eval_and_record();
      ++clk_sys_cycles_;
      // The guard trips only after STALL_CYCLES without TCK while EXTEST owns
      // the pins, or at a system reset while they are owned; the flows here
      // do neither, so the override never acts and tdo_oe follows the TAP.
      if (top_->guard_tripped && !guard_reported_) {
        error("guard_tripped rose although TCK never stalled under EXTEST");
        guard_reported_ = true;
      }
    }
  }

  int tdo() const { return top_->tdo; }
  int tdo_oe() const { return top_->tdo_oe; }
  vox::TapState model_state() const { return model_state_; }
  uint64_t rising_edges() const { return rising_edges_; }
  // Reference state after every tck rising edge since power-up.
  const std::vector<vox::TapState>& edge_states() const { return edge_states_; }
  uint64_t clk_sys_cycles() const { return clk_sys_cycles_; }
  uint64_t time_ps() const { return context_->time(); }
  int errors() const { return errors_; }
  bool sim_stopped() const { return context_->gotFinish() || context_->gotError(); }
  std::mt19937& rng() { return rng_; }

  int transitions_covered() const {
    int covered = 0;
    for (bool seen : transition_seen_) covered += seen ? 1 : 0;
    return covered;
  }
  void report_uncovered() const {
    for (int code = 0; code < 16; ++code)
      for (int tms = 0; tms < 2; ++tms)
        if (!transition_seen_[code * 2 + tms])
          std::printf("FAIL transition not exercised: %s with tms=%d\n",
                      vox::tap_state_name(static_cast<vox::TapState>(code)), tms);
  }

  void error(const std::string& what) {
    ++errors_;
    if (errors_ <= kMaxReportedErrors)
      std::printf("FAIL t=%llu ps edge=%llu: %s\n", static_cast<unsigned long long>(time_ps()),
                  static_cast<unsigned long long>(rising_edges_), what.c_str());
  }

 private:
  void advance(uint64_t delta_ps) { context_->timeInc(delta_ps); }

  void eval_and_record() {
    top_->eval();
    if (vcd_) {
      const int values[5] = {top_->tck, top_->tms, top_->tdi, top_->tdo, top_->trst_n};
      vcd_->sample(time_ps(), values);
    }
  }

  void record_transition(vox::TapState from, bool tms) {
    transition_seen_[static_cast<int>(from) * 2 + (tms ? 1 : 0)] = true;
  }

  void check_state(const char* when) {
    const auto rtl_state = static_cast<vox::TapState>(top_->rootp->vox_scan__DOT__tap_state & 0xF);
    if (rtl_state != model_state_) {
      std::ostringstream msg;
      msg << "TAP state " << when << ": RTL " << vox::tap_state_name(rtl_state) << ", model "
          << vox::tap_state_name(model_state_);
      error(msg.str());
    }
  }

  // tdo_oe is retimed on the falling edge (high in Shift-IR and Shift-DR only)
  // and cleared by trst_n; between those events it holds.
  void check_tdo_oe(const char* when) {
    const int expected = expected_tdo_oe_ ? 1 : 0;
    if (top_->tdo_oe != expected) {
      std::ostringstream msg;
      msg << "tdo_oe " << when << " in " << vox::tap_state_name(model_state_) << ": got "
          << static_cast<int>(top_->tdo_oe) << ", expected " << expected;
      error(msg.str());
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vvox_scan> top_;
  std::mt19937 rng_;
  VcdWriter* vcd_ = nullptr;
  vox::TapState model_state_ = vox::kTestLogicReset;
  bool trst_asserted_ = false;
  bool expected_tdo_oe_ = false;
  bool transition_seen_[kTransitionCount] = {};
  std::vector<vox::TapState> edge_states_;
  uint64_t rising_edges_ = 0;
  uint64_t clk_sys_cycles_ = 0;
  int errors_ = 0;
  bool guard_reported_ = false;
};

// ---------------------------------------------------------------- server mode

int write_all(int fd, const std::string& data) {
  size_t done = 0;
  while (done < data.size()) {
    const ssize_t written = ::write(fd, data.data() + done, data.size() - done);
    if (written < 0) {
      if (errno == EINTR) continue;
      return -1;
    }
    done += static_cast<size_t>(written);
  }
  return 0;
}

struct ServerCounts {
  uint64_t commands = 0;
  uint64_t writes = 0;
  uint64_t reads = 0;
  uint64_t reads_undriven = 0;
  uint64_t resets = 0;
  uint64_t bad_commands = 0;
};

// Executes one remote_bitbang command; returns the reason to stop, or null.
const char* serve_command(Bench& bench, char command, ServerCounts& counts, std::string& replies) {
  if (command >= '0' && command <= '7') {
    const int bits = command - '0';
    ++counts.writes;
    bench.set_pins((bits >> 2) & 1, (bits >> 1) & 1, bits & 1);
    bench.run_clk_sys(kClkSysCyclesPerWrite);
  } else if (command == 'R') {
    ++counts.reads;
    // TDO is high-Z outside Shift-xR; a board pull-up reads as 1. OpenOCD
    // samples only inside a shift, so an undriven read is a failure.
    if (!bench.tdo_oe()) ++counts.reads_undriven;
    replies.push_back(bench.tdo_oe() ? static_cast<char>('0' + bench.tdo()) : '1');
  } else if (command >= 'r' && command <= 'u') {
    // r s t u: (trst, srst) = 00 01 10 11, 1 = asserted; srst is rst_sys.
    const int bits = command - 'r';
    ++counts.resets;
    bench.set_trst((bits & 2) != 0);
    bench.set_sys_reset((bits & 1) != 0);
    bench.run_clk_sys(kClkSysCyclesPerReset);
  } else if (command == 'z') {
    bench.run_clk_sys(kClkSysCyclesPerMicrosecond);
  } else if (command == 'Z') {
    bench.run_clk_sys(kClkSysCyclesPerMillisecond);
  } else if (command == 'B' || command == 'b') {
    // The blink LED has no counterpart here.
  } else if (command == 'Q') {
    return "quit command";
  } else {
    // Includes the SWD letters: this TAP has no SWD port.
    ++counts.bad_commands;
    if (counts.bad_commands <= kMaxReportedErrors)
      std::printf("FAIL unknown remote_bitbang command 0x%02x\n",
                  static_cast<unsigned>(static_cast<unsigned char>(command)));
  }
  if (bench.sim_stopped()) return "simulation stop (assertion or $fatal)";
  return nullptr;
}

int listen_unix(const std::string& socket_path) {
  sockaddr_un addr{};
  addr.sun_family = AF_UNIX;
  if (socket_path.size() >= sizeof(addr.sun_path)) {
    std::printf("FAIL socket path too long: %s\n", socket_path.c_str());
    return -1;
  }
  std::strncpy(addr.sun_path, socket_path.c_str(), sizeof(addr.sun_path) - 1);
  struct stat info{};
  if (::lstat(socket_path.c_str(), &info) == 0) {
    if (!S_ISSOCK(info.st_mode)) {
      std::printf("FAIL %s exists and is not a socket\n", socket_path.c_str());
      return -1;
    }
    ::unlink(socket_path.c_str());
  }
  const int listen_fd = ::socket(AF_UNIX, SOCK_STREAM, 0);
  if (listen_fd < 0 || ::bind(listen_fd, reinterpret_cast<sockaddr*>(&addr), sizeof(addr)) != 0 ||
      ::listen(listen_fd, 1) != 0) {
    std::printf("FAIL cannot listen on %s: %s\n", socket_path.c_str(), std::strerror(errno));
    if (listen_fd >= 0) ::close(listen_fd);
    return -1;
  }
  return listen_fd;
}

int run_server(Bench& bench, const std::string& socket_path, int max_seconds,
               uint64_t max_commands) {
  using Clock = std::chrono::steady_clock;
  const auto deadline = Clock::now() + std::chrono::seconds(max_seconds);
  auto ms_left = [&]() -> int {
    const auto left =
        std::chrono::duration_cast<std::chrono::milliseconds>(deadline - Clock::now());
    return left.count() > 0 ? static_cast<int>(left.count()) : 0;
  };

  const int listen_fd = listen_unix(socket_path);
  if (listen_fd < 0) return 1;
  std::printf("listening on %s\n", socket_path.c_str());
  std::fflush(stdout);

  pollfd accept_poll{listen_fd, POLLIN, 0};
  if (::poll(&accept_poll, 1, ms_left()) <= 0) {
    std::printf("FAIL no client connected within %d s\n", max_seconds);
    ::close(listen_fd);
    ::unlink(socket_path.c_str());
    return 1;
  }
  // One client only: the socket is removed once it has connected.
  const int conn_fd = ::accept(listen_fd, nullptr, nullptr);
  ::close(listen_fd);
  ::unlink(socket_path.c_str());
  if (conn_fd < 0) {
    std::printf("FAIL accept: %s\n", std::strerror(errno));
    return 1;
  }

  ServerCounts counts;
  const char* ended_by = nullptr;
  char buffer[4096];
  std::string replies;
  while (!ended_by) {
    if (ms_left() == 0) {
      ended_by = "wall-time limit";
      break;
    }
    pollfd data_poll{conn_fd, POLLIN, 0};
    const int ready = ::poll(&data_poll, 1, ms_left());
    if (ready < 0 && errno == EINTR) continue;
    if (ready <= 0) {
      ended_by = "wall-time limit";
      break;
    }
    const ssize_t count = ::read(conn_fd, buffer, sizeof(buffer));
    if (count < 0 && errno == EINTR) continue;
    if (count <= 0) {
      ended_by = "socket close";
      break;
    }
    for (ssize_t idx = 0; idx < count && !ended_by; ++idx) {
      if (++counts.commands > max_commands) {
        ended_by = "command-count limit";
        break;
      }
      ended_by = serve_command(bench, buffer[idx], counts, replies);
    }
    // OpenOCD collects read answers in order, so they can wait until the
    // bytes received so far are consumed.
    if (!replies.empty()) {
      if (write_all(conn_fd, replies) != 0 && !ended_by) ended_by = "socket write error";
      replies.clear();
    }
  }
  ::close(conn_fd);
  std::printf(
      "jtag_server: ended by %s; %llu commands (%llu writes, %llu reads, %llu resets), "
      "%llu tck rising edges, %llu clk_sys cycles\n",
      ended_by, static_cast<unsigned long long>(counts.commands),
      static_cast<unsigned long long>(counts.writes), static_cast<unsigned long long>(counts.reads),
      static_cast<unsigned long long>(counts.resets),
      static_cast<unsigned long long>(bench.rising_edges()),
      static_cast<unsigned long long>(bench.clk_sys_cycles()));
  const bool clean_end =
      std::strcmp(ended_by, "quit command") == 0 || std::strcmp(ended_by, "socket close") == 0;
  if (!clean_end) std::printf("FAIL server ended by %s\n", ended_by);
  if (counts.reads_undriven)
    std::printf("FAIL %llu TDO reads while tdo_oe was low\n",
                static_cast<unsigned long long>(counts.reads_undriven));
  if (counts.bad_commands)
    std::printf("FAIL %llu unknown commands\n",
                static_cast<unsigned long long>(counts.bad_commands));
  if (counts.writes == 0) std::printf("FAIL the client drove no TAP pin\n");
  if (bench.errors()) std::printf("FAIL %d check errors\n", bench.errors());
  if (!clean_end || counts.reads_undriven || counts.bad_commands || counts.writes == 0 ||
      bench.errors() || bench.sim_stopped())
    return 1;
  std::printf("PASS jtag_server\n");
  return 0;
}

// ---------------------------------------------------------------- script mode

struct ScriptRun {
  Bench& bench;
  int half_cycles;
  std::vector<std::string> tdo_refs;  // one line per entry into Update-xR
  uint64_t cycles = 0;
  bool random_seen = false;
  // Expected TDO of the scan in progress, in shift order; empty if unchecked.
  std::string expect_bits;
  std::string expect_kind;
  std::string shifted_bits;
  int script_errors = 0;

  // One TCK cycle: falling edge with new TMS/TDI, then the rising edge.
  void clock(int tms, int tdi) {
    bench.set_pins(0, tms, tdi);
    bench.run_clk_sys(half_cycles);
    const vox::TapState before = bench.model_state();
    const int tdo_at_edge = bench.tdo();
    bench.set_pins(1, tms, tdi);
    bench.run_clk_sys(half_cycles);
    const vox::TapState after = bench.model_state();
    ++cycles;
    // TDO is sampled at each rising edge that leaves Shift-xR.
    if (in_shift(before)) shifted_bits.push_back(static_cast<char>('0' + tdo_at_edge));
    if (after == vox::kUpdateIr || after == vox::kUpdateDr) close_scan(after);
  }

  void close_scan(vox::TapState update_state) {
    const std::string kind = update_state == vox::kUpdateIr ? "IR" : "DR";
    if (expect_bits.empty()) {
      tdo_refs.push_back(kind + " *");
    } else {
      if (kind != expect_kind || shifted_bits != expect_bits) {
        std::ostringstream msg;
        msg << kind << " scan TDO (shift order) " << shifted_bits << ", expected " << expect_kind
            << " " << expect_bits;
        bench.error(msg.str());
      }
      // sigrok prints the last bit shifted out first.
      tdo_refs.push_back(kind + " " + std::string(expect_bits.rbegin(), expect_bits.rend()));
    }
    expect_bits.clear();
    expect_kind.clear();
    shifted_bits.clear();
  }

  void script_error(int line_no, const std::string& what) {
    ++script_errors;
    std::printf("FAIL sequence line %d: %s\n", line_no, what.c_str());
  }
};

bool parse_bits(const std::string& text, std::string& bits) {
  if (text.empty()) return false;
  for (char bit : text)
    if (bit != '0' && bit != '1') return false;
  bits = text;
  return true;
}

bool parse_hex(const std::string& text, uint64_t& value) {
  if (text.size() < 3 || text.size() > 18 || text[0] != '0' || (text[1] != 'x' && text[1] != 'X'))
    return false;
  char* end = nullptr;
  errno = 0;
  value = std::strtoull(text.c_str() + 2, &end, 16);
  return errno == 0 && end && *end == '\0';
}

bool parse_count(const std::string& text, uint64_t& value) {
  if (text.empty() || text.size() > 9) return false;
  for (char digit : text)
    if (digit < '0' || digit > '9') return false;
  value = std::strtoull(text.c_str(), nullptr, 10);
  return true;
}

// Bits of value in shift order (LSB first).
std::string lsb_first(uint64_t value, int length) {
  std::string bits;
  for (int idx = 0; idx < length; ++idx)
    bits.push_back(static_cast<char>('0' + ((value >> idx) & 1)));
  return bits;
}

void run_scan(ScriptRun& run, bool is_ir, int length, uint64_t tdi_value) {
  // From Run-Test/Idle: Select-DR (, Select-IR), Capture, Shift.
  run.clock(1, 0);
  if (is_ir) run.clock(1, 0);
  run.clock(0, 0);
  run.clock(0, 0);
  for (int idx = 0; idx < length; ++idx)
    run.clock(idx == length - 1 ? 1 : 0, static_cast<int>((tdi_value >> idx) & 1));
  run.clock(1, 0);  // Update
  run.clock(0, 0);  // Run-Test/Idle
}

void run_line(ScriptRun& run, int line_no, const std::vector<std::string>& fields) {
  Bench& bench = run.bench;
  const std::string& verb = fields[0];
  if (verb == "tms") {
    std::string tms_bits;
    std::string tdi_bits;
    if (fields.size() < 2 || fields.size() > 3 || !parse_bits(fields[1], tms_bits)) {
      run.script_error(line_no, "expected: tms BITS [TDI_BITS]");
      return;
    }
    if (fields.size() == 3 &&
        (!parse_bits(fields[2], tdi_bits) || tdi_bits.size() != tms_bits.size())) {
      run.script_error(line_no, "TDI bits must be 0/1 and as many as the TMS bits");
      return;
    }
    if (tdi_bits.empty()) tdi_bits.assign(tms_bits.size(), '0');
    for (size_t idx = 0; idx < tms_bits.size(); ++idx)
      run.clock(tms_bits[idx] - '0', tdi_bits[idx] - '0');
  } else if (verb == "irscan" || verb == "drscan") {
    const bool is_ir = verb == "irscan";
    uint64_t length = 0;
    uint64_t tdi_value = 0;
    uint64_t expect_value = 0;
    const bool has_expect = fields.size() == 5 && fields[3] == "expect";
    if ((fields.size() != 3 && !has_expect) || !parse_count(fields[1], length) || length < 1 ||
        length > 64 || !parse_hex(fields[2], tdi_value) ||
        (has_expect && !parse_hex(fields[4], expect_value))) {
      run.script_error(line_no, "expected: irscan|drscan LENGTH 0xTDI [expect 0xTDO]");
      return;
    }
    if (is_ir && length != static_cast<uint64_t>(kIrLen)) {
      run.script_error(line_no, "an irscan shifts exactly IR_LEN bits");
      return;
    }
    if (bench.model_state() != vox::kRunIdle) {
      run.script_error(line_no, "a scan starts in Run-Test/Idle");
      return;
    }
    if (has_expect) {
      run.expect_kind = is_ir ? "IR" : "DR";
      run.expect_bits = lsb_first(expect_value, static_cast<int>(length));
    }
    run_scan(run, is_ir, static_cast<int>(length), tdi_value);
  } else if (verb == "sysreset") {
    uint64_t cycles = 0;
    if (fields.size() != 2 || !parse_count(fields[1], cycles) || cycles < kMinSysResetCycles) {
      run.script_error(line_no, "expected: sysreset CYCLES (at least 4)");
      return;
    }
    // After a random run EXTEST may own the pins, and a system reset then
    // trips the guard by design; this sequence checks only the TAP.
    if (run.random_seen) {
      run.script_error(line_no, "sysreset is allowed only before any random line");
      return;
    }
    bench.set_sys_reset(true);
    bench.run_clk_sys(static_cast<int>(cycles));
    bench.set_sys_reset(false);
    bench.run_clk_sys(run.half_cycles);
  } else if (verb == "random") {
    uint64_t count = 0;
    if (fields.size() != 2 || !parse_count(fields[1], count) || count > kMaxScriptCycles) {
      run.script_error(line_no, "expected: random COUNT");
      return;
    }
    run.random_seen = true;
    for (uint64_t idx = 0; idx < count && bench.rising_edges() <= kMaxScriptCycles; ++idx) {
      const uint32_t draw = bench.rng()();
      run.clock(draw & 1, (draw >> 1) & 1);
    }
  } else {
    run.script_error(line_no, "unknown directive " + verb);
  }
}

int run_script(Bench& bench, const std::string& script_path, const std::string& states_path,
               const std::string& tdo_path, int half_cycles) {
  std::ifstream script(script_path);
  if (!script) {
    std::printf("FAIL cannot read %s\n", script_path.c_str());
    return 1;
  }
  ScriptRun run{bench, half_cycles};
  std::string line;
  int line_no = 0;
  while (std::getline(script, line) && !bench.sim_stopped()) {
    ++line_no;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream words(line);
    std::vector<std::string> fields;
    for (std::string word; words >> word;) fields.push_back(word);
    if (fields.empty()) continue;
    run_line(run, line_no, fields);
    if (bench.rising_edges() > kMaxScriptCycles) {
      run.script_error(line_no, "sequence exceeds the cycle limit");
      break;
    }
  }
  // End on a falling edge so that the VCD closes on a full last cycle.
  bench.set_pins(0, 0, 0);
  bench.run_clk_sys(half_cycles);

  std::ofstream states_out(states_path);
  for (const auto state : bench.edge_states()) states_out << vox::tap_state_name(state) << "\n";
  std::ofstream tdo_out(tdo_path);
  for (const auto& ref : run.tdo_refs) tdo_out << ref << "\n";
  states_out.close();
  tdo_out.close();
  if (states_out.fail() || tdo_out.fail()) {
    std::printf("FAIL cannot write %s or %s\n", states_path.c_str(), tdo_path.c_str());
    return 1;
  }
  const int covered = bench.transitions_covered();
  std::printf(
      "jtag_server script: %llu tck cycles after %d at power-up, %zu scans, %d of %d TAP "
      "transitions\n",
      static_cast<unsigned long long>(run.cycles), kPowerUpTckCycles, run.tdo_refs.size(), covered,
      kTransitionCount);
  if (covered != kTransitionCount) bench.report_uncovered();
  if (run.cycles == 0) std::printf("FAIL the sequence drove no tck cycle\n");
  if (run.script_errors || bench.errors() || bench.sim_stopped() || covered != kTransitionCount ||
      run.cycles == 0) {
    std::printf("FAIL jtag_server script: %d sequence errors, %d check errors\n", run.script_errors,
                bench.errors());
    return 1;
  }
  std::printf("PASS jtag_server script\n");
  return 0;
}

void usage() {
  std::printf(
      "usage: jtag_server --socket PATH [--vcd OUT] [--max-seconds S] [--max-commands N]\n"
      "       jtag_server --script FILE --vcd OUT --states OUT --tdo OUT [--half-cycles N]\n"
      "       (plus +verilator+seed+N +verilator+rand+reset+2 +seed=N)\n");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // An assertion failure ends the run through gotError(); the caller sees it
  // as a failure.
  context->fatalOnError(false);

  std::string socket_path;
  std::string script_path;
  std::string vcd_path;
  std::string states_path;
  std::string tdo_path;
  int max_seconds = kDefaultMaxSeconds;
  uint64_t max_commands = kDefaultMaxCommands;
  int half_cycles = kDefaultTckHalfCycles;
  uint32_t seed = 1;
  for (int idx = 1; idx < argc; ++idx) {
    const std::string arg = argv[idx];
    const bool has_value = idx + 1 < argc;
    if (arg == "--socket" && has_value) {
      socket_path = argv[++idx];
    } else if (arg == "--script" && has_value) {
      script_path = argv[++idx];
    } else if (arg == "--vcd" && has_value) {
      vcd_path = argv[++idx];
    } else if (arg == "--states" && has_value) {
      states_path = argv[++idx];
    } else if (arg == "--tdo" && has_value) {
      tdo_path = argv[++idx];
    } else if (arg == "--max-seconds" && has_value) {
      max_seconds = std::atoi(argv[++idx]);
    } else if (arg == "--max-commands" && has_value) {
      max_commands = std::strtoull(argv[++idx], nullptr, 10);
    } else if (arg == "--half-cycles" && has_value) {
      half_cycles = std::atoi(argv[++idx]);
    } else if (arg.rfind("+seed=", 0) == 0) {
      seed = static_cast<uint32_t>(std::strtoul(arg.c_str() + 6, nullptr, 10));
    } else if (arg.rfind("+verilator+", 0) == 0) {
      // Taken by commandArgs above.
    } else {
      std::printf("FAIL unknown argument %s\n", arg.c_str());
      usage();
      return 1;
    }
  }
  const bool server_mode = !socket_path.empty();
  const bool script_mode = !script_path.empty();
  if (server_mode == script_mode ||
      (script_mode && (vcd_path.empty() || states_path.empty() || tdo_path.empty()))) {
    std::printf("FAIL choose exactly one mode with all its files\n");
    usage();
    return 1;
  }
  if (half_cycles < kMinTckHalfCycles || max_seconds < 1 || max_commands < 1) {
    std::printf("FAIL --half-cycles must be >= %d (f_tck <= f_clk_sys / 4); limits must be >= 1\n",
                kMinTckHalfCycles);
    return 1;
  }

  VcdWriter vcd;
  Bench bench(context.get(), seed);
  if (!vcd_path.empty()) {
    if (!vcd.open(vcd_path)) {
      std::printf("FAIL cannot write %s\n", vcd_path.c_str());
      return 1;
    }
    bench.attach_vcd(&vcd);
  }
  bench.power_up();
  int status = 0;
  if (bench.errors() || bench.sim_stopped()) {
    std::printf("FAIL power-up: %d check errors\n", bench.errors());
    status = 1;
  } else if (server_mode) {
    status = run_server(bench, socket_path, max_seconds, max_commands);
  } else {
    status = run_script(bench, script_path, states_path, tdo_path, half_cycles);
  }
  if (!vcd.finish(bench.time_ps())) {
    std::printf("FAIL cannot write %s\n", vcd_path.c_str());
    status = 1;
  }
  if (bench.sim_stopped()) {
    std::printf("FAIL simulation stopped by an assertion or $fatal\n");
    status = 1;
  }
  return status;
}
