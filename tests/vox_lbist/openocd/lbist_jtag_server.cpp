// OpenOCD harness of vox_lbist: runs the power-on self-test (AUTO_START) on
// clk_sys until done, checks pass, the records and the hand-back against the
// specification, then serves OpenOCD's remote_bitbang protocol on a Unix
// socket on the external TAP pins, checking the target's TAP state and
// ext_tdo_oe against tests/model/tap_model.h after every external TCK edge.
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
#include <memory>
#include <string>
#include <vector>

#include "Vlbist_openocd_top.h"
#include "Vlbist_openocd_top___024root.h"
#include "tap_model.h"
#include "verilated.h"

namespace {

// clk_sys at 400 MHz; simulated time is in picoseconds.
constexpr uint64_t kClkSysHalfPs = 1250;
// Power-up as tests/vox_lbist/top/tb_lbist_top.sv: rst_sys held with the
// external TCK reaching the target directly for 8 cycles (TMS 1), then
// released 20 cycles after ext_trst_n (the spec asks for >= 4 cycles).
constexpr int kPorTrstLowCycles = 2;
constexpr int kPowerUpTckCycles = 8;
constexpr int kPowerUpTckHalfCycles = 4;
constexpr int kResetHoldCycles = 20;
// The spec's cycle budget: a run at the defaults (counting set) is about
// 5,850 cycles, within 10,000. The self-test phase gives up after 4 times it.
constexpr uint64_t kBudgetCycles = 10000;
constexpr uint64_t kSelfTestLimitCycles = 4 * kBudgetCycles;
constexpr int kCfgWaitCycles = 20000;
constexpr int kStatusTries = 50;
// remote_bitbang timing: every write is half a TCK period of 4 clk_sys
// cycles (50 MHz, the external TCK's maximum at 400 MHz); a reset command is
// held 4 cycles; 'z' is 1 us and 'Z' 1 ms of clk_sys.
constexpr int kClkSysCyclesPerWrite = 4;
constexpr int kClkSysCyclesPerReset = 4;
constexpr int kClkSysCyclesPerMicrosecond = 400;
constexpr int kClkSysCyclesPerMillisecond = 400000;
constexpr int kMaxReportedErrors = 20;
constexpr uint64_t kDefaultMaxCommands = 1000000;
constexpr int kDefaultMaxSeconds = 60;

// Values from doc/vox_lbist.rst (records, READ indices) at the defaults.
constexpr uint32_t kIdcode = 0x1B5CA0C3;
constexpr uint32_t kStartRecordAuto = 0x40000001;  // START, source 1 AUTO_START
// SUMMARY: pass 1, cause NONE, 0 failing pins, first failing pattern 1023.
constexpr uint32_t kSummaryPass = 0x210003FF;
constexpr uint32_t kReadStatus = 0x98000000;
constexpr uint32_t kReadResult = 0x9A000000;
constexpr uint32_t kReadFailCount = 0x9B000000;
constexpr uint32_t kReadRunCycles = 0x9C000000;
constexpr uint32_t kReadIdLow = 0x9D000000;
constexpr uint32_t kReadIdHigh = 0x9E000000;
constexpr uint32_t kReadRecordType = 7;

bool in_shift(vox::TapState state) { return state == vox::kShiftDr || state == vox::kShiftIr; }

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(new Vlbist_openocd_top{context, "top"}) {}
  ~Bench() { top_->final(); }

  // Both resets, the target's first trst_n assertion an edge, TCK edges under
  // rst_sys, then rst_sys released: AUTO_START starts the run.
  void power_up() {
    top_->clk_sys = 0;
    top_->rst_sys = 1;
    top_->ext_tck = 0;
    top_->ext_tms = 1;
    top_->ext_tdi = 1;
    top_->ext_trst_n = 0;
    top_->por_trst_high = 1;
    top_->por_trst_low = 0;
    top_->por_tck_direct = 1;
    top_->s_cfg_valid = 0;
    top_->s_cfg_data = 0;
    top_->checks_on = 0;
    top_->eval();
    // The first evaluation can count trst_n's time-0 value as a rising edge
    // with the target's flops still random; assertions are off for it only.
    top_->checks_on = 1;
    top_->eval();
    top_->por_trst_high = 0;
    top_->por_trst_low = 1;
    run_clk_sys(kPorTrstLowCycles);
    top_->por_trst_low = 0;
    run_clk_sys(1);
    for (int idx = 0; idx < kPowerUpTckCycles; ++idx) {
      top_->ext_tck = 1;
      run_clk_sys(kPowerUpTckHalfCycles);
      top_->ext_tck = 0;
      run_clk_sys(kPowerUpTckHalfCycles);
    }
    top_->por_tck_direct = 0;
    top_->ext_trst_n = 1;
    run_clk_sys(kResetHoldCycles);
    top_->rst_sys = 0;
    top_->eval();
  }

  // One clk_sys cycle; a record valid before the rising edge is taken there
  // (m_evt_ready is tied 1).
  void run_clk_sys(int cycles) {
    for (int cycle = 0; cycle < cycles; ++cycle) {
      // Before the first edge under rst_sys the record port is still random.
      if (top_->m_evt_valid && !top_->rst_sys) records_.push_back(top_->m_evt_data);
      context_->timeInc(kClkSysHalfPs);
      top_->clk_sys = 1;
      top_->eval();
      context_->timeInc(kClkSysHalfPs);
      top_->clk_sys = 0;
      top_->eval();
      ++clk_sys_cycles_;
      if (top_->guard_tripped && !guard_reported_) {
        error("the target's guard tripped");
        guard_reported_ = true;
      }
    }
  }

  // A config word, held until taken; true if taken.
  bool send_cfg(uint32_t word) {
    top_->s_cfg_valid = 1;
    top_->s_cfg_data = word;
    top_->eval();
    for (int waited = 0; waited < kCfgWaitCycles; ++waited) {
      const bool taken = top_->s_cfg_ready;
      run_clk_sys(1);
      if (taken) {
        top_->s_cfg_valid = 0;
        top_->eval();
        return true;
      }
    }
    top_->s_cfg_valid = 0;
    top_->eval();
    return false;
  }

  // READ of a field: the value of its config record (type 7, tag = index).
  bool read_field(uint32_t word, uint32_t& value) {
    const size_t seen = records_.size();
    if (!send_cfg(word)) {
      error("s_cfg_ready stuck low");
      return false;
    }
    // Config records (types 5 to 7) answer the word; result records that are
    // still being sent stay in the list.
    auto is_cfg_record = [](uint32_t rec) { return (rec >> 28) >= 5 && (rec >> 28) <= 7; };
    size_t found = seen;
    for (int waited = 0; waited < kCfgWaitCycles; ++waited) {
      while (found < records_.size() && !is_cfg_record(records_[found])) ++found;
      if (found < records_.size()) break;
      run_clk_sys(1);
    }
    if (found >= records_.size()) {
      error("no config record for a READ");
      return false;
    }
    const uint32_t rec = records_[found];
    records_.erase(records_.begin() + static_cast<long>(found));
    const uint32_t index = (word >> 24) & 0x7F;
    if ((rec >> 28) != kReadRecordType || ((rec >> 20) & 0xFF) != index) {
      char msg[96];
      std::snprintf(msg, sizeof(msg), "READ %02x: record %08x", word >> 24, rec);
      error(msg);
      return false;
    }
    value = rec & 0xFFFFF;
    return true;
  }

  // External TAP pins; the reference model follows the TCK edges.
  void set_pins(int tck, int tms, int tdi) {
    const int old_tck = top_->ext_tck;
    top_->ext_tck = tck;
    top_->ext_tms = tms;
    top_->ext_tdi = tdi;
    top_->eval();
    if (!old_tck && tck) {
      const vox::TapState before = model_state_;
      model_state_ = trst_asserted_ ? vox::kTestLogicReset : vox::tap_next(before, tms != 0);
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
    top_->ext_trst_n = asserted ? 0 : 1;
    top_->eval();
    if (asserted) {
      model_state_ = vox::kTestLogicReset;
      expected_tdo_oe_ = false;
      check_state("with ext_trst_n asserted");
      check_tdo_oe("with ext_trst_n asserted");
    }
  }

  void check_state(const char* when) {
    const auto rtl_state =
        static_cast<vox::TapState>(top_->rootp->lbist_openocd_top__DOT__u_scan__DOT__tap_state & 0xF);
    if (rtl_state != model_state_) {
      std::string msg = std::string("target TAP state ") + when + ": RTL " +
                        vox::tap_state_name(rtl_state) + ", model " +
                        vox::tap_state_name(model_state_);
      error(msg);
    }
  }

  void check_tdo_oe(const char* when) {
    const int expected = expected_tdo_oe_ ? 1 : 0;
    if (top_->ext_tdo_oe != expected) {
      char msg[160];
      std::snprintf(msg, sizeof(msg), "ext_tdo_oe %s in %s: got %d, expected %d", when,
                    vox::tap_state_name(model_state_), static_cast<int>(top_->ext_tdo_oe),
                    expected);
      error(msg);
    }
  }

  void error(const std::string& what) {
    ++errors_;
    if (errors_ <= kMaxReportedErrors)
      std::printf("FAIL cycle=%llu tck_edge=%llu: %s\n",
                  static_cast<unsigned long long>(clk_sys_cycles_),
                  static_cast<unsigned long long>(rising_edges_), what.c_str());
  }

  Vlbist_openocd_top& top() { return *top_; }
  std::vector<uint32_t>& records() { return records_; }
  int tdo() const { return top_->ext_tdo; }
  int tdo_oe() const { return top_->ext_tdo_oe; }
  uint64_t rising_edges() const { return rising_edges_; }
  uint64_t clk_sys_cycles() const { return clk_sys_cycles_; }
  int errors() const { return errors_; }
  bool sim_stopped() const { return context_->gotFinish() || context_->gotError(); }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vlbist_openocd_top> top_;
  std::vector<uint32_t> records_;
  // After the hand-back the target's TAP is in Test-Logic-Reset (spec).
  vox::TapState model_state_ = vox::kTestLogicReset;
  bool trst_asserted_ = false;
  bool expected_tdo_oe_ = false;
  uint64_t rising_edges_ = 0;
  uint64_t clk_sys_cycles_ = 0;
  int errors_ = 0;
  bool guard_reported_ = false;
};

// ---------------------------------------------------------------- self-test

int run_self_test(Bench& bench) {
  auto& top = bench.top();
  const uint64_t start = bench.clk_sys_cycles();
  while (!top.lbist_done && bench.clk_sys_cycles() - start < kSelfTestLimitCycles &&
         !bench.sim_stopped())
    bench.run_clk_sys(1);
  const uint64_t cycles_to_done = bench.clk_sys_cycles() - start;
  if (!top.lbist_done) {
    std::printf("FAIL self-test: lbist_done not high after %llu cycles (busy %d)\n",
                static_cast<unsigned long long>(cycles_to_done), top.lbist_busy);
    return 1;
  }
  if (!top.lbist_pass || top.lbist_busy) {
    std::printf("FAIL self-test: done with pass %d busy %d, expected pass 1 busy 0\n",
                top.lbist_pass, top.lbist_busy);
    return 1;
  }
  // Hand-back: STATUS until the selector is EXT ([3] 0) and the records are
  // sent ([5] 0); then busy 0, done 1, pass 1.
  uint32_t status = 0xFFFFF;
  for (int tries = 0; tries < kStatusTries && (status & 0x28); ++tries)
    if (!bench.read_field(kReadStatus, status)) break;
  if ((status & 0xFFFFF) != 0x6) {
    std::printf("FAIL self-test: STATUS %05x after the run, expected 00006\n", status);
    return 1;
  }
  const std::vector<uint32_t> records = bench.records();
  if (records.size() != 2 || records[0] != kStartRecordAuto || records[1] != kSummaryPass) {
    std::printf("FAIL self-test: %zu records", records.size());
    for (uint32_t rec : records) std::printf(" %08x", rec);
    std::printf(", expected %08x %08x\n", kStartRecordAuto, kSummaryPass);
    return 1;
  }
  uint32_t result = 0, fail_count = 0, run_cycles = 0, id_low = 0, id_high = 0;
  if (!bench.read_field(kReadResult, result) || !bench.read_field(kReadFailCount, fail_count) ||
      !bench.read_field(kReadRunCycles, run_cycles) || !bench.read_field(kReadIdLow, id_low) ||
      !bench.read_field(kReadIdHigh, id_high))
    return 1;
  const uint32_t idcode = ((id_high & 0xFFFF) << 16) | (id_low & 0xFFFF);
  int bad = 0;
  if (result != (1023u << 4)) {
    std::printf("FAIL self-test: RESULT %05x, expected cause 0 first 1023 (03ff0)\n", result);
    ++bad;
  }
  if (fail_count != 0) {
    std::printf("FAIL self-test: failing pin count %u, expected 0\n", fail_count);
    ++bad;
  }
  if (idcode != kIdcode) {
    std::printf("FAIL self-test: captured IDCODE %08x, expected %08x\n", idcode, kIdcode);
    ++bad;
  }
  if (run_cycles >= kBudgetCycles) {
    std::printf("FAIL self-test: run cycles %u, budget %llu\n", run_cycles,
                static_cast<unsigned long long>(kBudgetCycles));
    ++bad;
  }
  std::printf("FIGURE top_lbist_openocd_selftest_cycles value=%u target=<%llu (start edge to done)\n",
              run_cycles, static_cast<unsigned long long>(kBudgetCycles));
  // The target's TAP must be in Test-Logic-Reset with ext_tdo_oe low.
  bench.check_state("at hand-back");
  bench.check_tdo_oe("at hand-back");
  if (bad || bench.errors()) return 1;
  std::printf("lbist_jtag_server: self-test done and passed after %llu cycles, handed back\n",
              static_cast<unsigned long long>(cycles_to_done));
  return 0;
}

// ---------------------------------------------------------------- server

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
  uint64_t srst_asserted = 0;
  uint64_t bad_commands = 0;
};

const char* serve_command(Bench& bench, char command, ServerCounts& counts, std::string& replies) {
  if (command >= '0' && command <= '7') {
    const int bits = command - '0';
    ++counts.writes;
    bench.set_pins((bits >> 2) & 1, (bits >> 1) & 1, bits & 1);
    bench.run_clk_sys(kClkSysCyclesPerWrite);
  } else if (command == 'R') {
    ++counts.reads;
    // OpenOCD samples only inside a shift, so an undriven read is a failure.
    if (!bench.tdo_oe()) ++counts.reads_undriven;
    replies.push_back(bench.tdo_oe() ? static_cast<char>('0' + bench.tdo()) : '1');
  } else if (command >= 'r' && command <= 'u') {
    // r s t u: (trst, srst) = 00 01 10 11. srst has no pin here: it would be
    // rst_sys, which restarts the self-test (AUTO_START); the config is
    // trst_only, so an asserted srst is a failure.
    const int bits = command - 'r';
    ++counts.resets;
    if (bits & 1) ++counts.srst_asserted;
    bench.set_trst((bits & 2) != 0);
    bench.run_clk_sys(kClkSysCyclesPerReset);
  } else if (command == 'z') {
    bench.run_clk_sys(kClkSysCyclesPerMicrosecond);
  } else if (command == 'Z') {
    bench.run_clk_sys(kClkSysCyclesPerMillisecond);
  } else if (command == 'B' || command == 'b') {
    // No blink LED.
  } else if (command == 'Q') {
    return "quit command";
  } else {
    ++counts.bad_commands;
    if (counts.bad_commands <= kMaxReportedErrors)
      std::printf("FAIL unknown remote_bitbang command 0x%02x\n",
                  static_cast<unsigned>(static_cast<unsigned char>(command)));
  }
  if (bench.top().lbist_busy) return "vox_lbist busy again";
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
    pollfd data_poll{conn_fd, POLLIN, 0};
    const int ready = ::poll(&data_poll, 1, ms_left());
    if (ready < 0 && errno == EINTR) continue;
    if (ready <= 0 || ms_left() == 0) {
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
    if (!replies.empty()) {
      if (write_all(conn_fd, replies) != 0 && !ended_by) ended_by = "socket write error";
      replies.clear();
    }
  }
  ::close(conn_fd);
  std::printf(
      "lbist_jtag_server: ended by %s; %llu commands (%llu writes, %llu reads, %llu resets), "
      "%llu external tck rising edges, %llu clk_sys cycles\n",
      ended_by, static_cast<unsigned long long>(counts.commands),
      static_cast<unsigned long long>(counts.writes), static_cast<unsigned long long>(counts.reads),
      static_cast<unsigned long long>(counts.resets),
      static_cast<unsigned long long>(bench.rising_edges()),
      static_cast<unsigned long long>(bench.clk_sys_cycles()));
  const bool clean_end =
      std::strcmp(ended_by, "quit command") == 0 || std::strcmp(ended_by, "socket close") == 0;
  if (!clean_end) std::printf("FAIL server ended by %s\n", ended_by);
  if (counts.reads_undriven)
    std::printf("FAIL %llu TDO reads while ext_tdo_oe was low\n",
                static_cast<unsigned long long>(counts.reads_undriven));
  if (counts.srst_asserted)
    std::printf("FAIL %llu reset commands asserted srst\n",
                static_cast<unsigned long long>(counts.srst_asserted));
  if (counts.bad_commands)
    std::printf("FAIL %llu unknown commands\n",
                static_cast<unsigned long long>(counts.bad_commands));
  if (counts.writes == 0) std::printf("FAIL the client drove no TAP pin\n");
  if (bench.errors()) std::printf("FAIL %d check errors\n", bench.errors());
  if (!clean_end || counts.reads_undriven || counts.srst_asserted || counts.bad_commands ||
      counts.writes == 0 || bench.errors() || bench.sim_stopped())
    return 1;
  std::printf("PASS lbist_jtag_server\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // An assertion failure ends the run through gotError().
  context->fatalOnError(false);
  std::string socket_path;
  int max_seconds = kDefaultMaxSeconds;
  uint64_t max_commands = kDefaultMaxCommands;
  for (int idx = 1; idx < argc; ++idx) {
    const std::string arg = argv[idx];
    const bool has_value = idx + 1 < argc;
    if (arg == "--socket" && has_value) {
      socket_path = argv[++idx];
    } else if (arg == "--max-seconds" && has_value) {
      max_seconds = std::atoi(argv[++idx]);
    } else if (arg == "--max-commands" && has_value) {
      max_commands = std::strtoull(argv[++idx], nullptr, 10);
    } else if (arg.rfind("+verilator+", 0) == 0) {
      // Taken by commandArgs above.
    } else {
      std::printf("FAIL unknown argument %s\n", arg.c_str());
      std::printf(
          "usage: lbist_jtag_server --socket PATH [--max-seconds S] [--max-commands N] "
          "[+verilator+seed+N +verilator+rand+reset+2]\n");
      return 1;
    }
  }
  if (socket_path.empty() || max_seconds < 1 || max_commands < 1) {
    std::printf("FAIL --socket is required; limits must be >= 1\n");
    return 1;
  }
  Bench bench(context.get());
  bench.power_up();
  int status = run_self_test(bench);
  if (status == 0) status = run_server(bench, socket_path, max_seconds, max_commands);
  if (bench.sim_stopped()) {
    std::printf("FAIL simulation stopped by an assertion or $fatal\n");
    status = 1;
  }
  return status;
}
