// TCK-domain reference of vox_scan, from doc/spec.rst: TAP controller,
// instruction register and decode, BYPASS, IDCODE, boundary-scan register and
// update latches, TDO retiming, and the TCK-side event records.
#pragma once
#include <cstdint>
#include <vector>

#include "tap_model.h"
#include "vox_params.h"

namespace vox {

class TckModel {
 public:
  explicit TckModel(const VoxParams& params) : params_(params) {
    bsr.assign(params_.n_cells(), 0);
    upd_o.assign(params_.n_bidir, 0);
    upd_oe.assign(params_.n_bidir, 0);
    set_trst(true);
    trst_low = false;
  }

  // trst_n: asserted is the asynchronous reset of the TAP side (spec:
  // Resets); it also sets evt_src's trst flag. evt_src's Test-Logic-Reset
  // history flops and the synchronizer flops are not reset.
  void set_trst(bool asserted) {
    trst_low = asserted;
    if (!asserted) return;
    state = kTestLogicReset;
    tlr = true;
    activity = false;
    load_ir_latch(params_.idcode_op);
    clear_update_latches();
    tdo = false;
    tdo_oe = false;
    ir_sr = 0;
    bypass_sr = false;
    idcode_sr = 0;
    for (auto& cell : bsr) cell = 0;
    trst_flag = true;
  }

  // tck rising edge. guard_tripped_in is the clk_sys level the TCK-side
  // synchronizer samples at this edge. TCK records written at this edge are
  // appended to records.
  void rise(bool tms, bool tdi, const std::vector<uint8_t>& core_o,
            const std::vector<uint8_t>& core_oe, const std::vector<uint8_t>& pad_i,
            bool guard_tripped_in, std::vector<uint32_t>* records) {
    ++rises;
    // The synchronizer is not reset: it samples under trst_n too.
    const bool status_sync = gt_sync2;
    gt_sync2 = gt_sync1;
    gt_sync1 = guard_tripped_in;
    // Records (spec: Events), at most one per edge: TAP_RESET at an edge that
    // finds the TAP in Test-Logic-Reset when, by either view of the previous
    // edge, it was not; its cause the trst flag. UPDATE_IR at the edge that
    // leaves Update-IR, with the latch loaded on the falling edge before.
    // Under trst_n the TAP is in Test-Logic-Reset and both history flops
    // still clock, so an entry by trst_n with tck running is written at the
    // first edge, and only once.
    const TapState current = state;
    const bool tlr_now = (current == kTestLogicReset);
    if (tlr_now && !(tlr_prev && tlr_after)) {
      records->push_back(
          make_record(kRecTapReset, false, 0, trst_flag ? kResetCauseTrst : kResetCauseTms));
    } else if (current == kUpdateIr) {
      records->push_back(make_record(kRecUpdateIr, false, 0, ir_value));
    }
    tlr_prev = tlr_now;
    // The state this edge leaves the TAP in: its next state, or
    // Test-Logic-Reset if trst_n is low at this edge (with tck running it
    // changes with tms timing and is sampled like tms). The trst flag is not
    // that level: it also holds a trst_n released before this edge, which
    // leaves the TAP to its next state.
    tlr_after = tap_next(current, tms) == kTestLogicReset || trst_low;
    // Under trst_n the TAP flops and the trst flag are held in reset; once
    // trst_n is high an edge clears the flag.
    if (trst_low) return;
    trst_flag = false;
    const int ir_len = params_.ir_len;
    switch (current) {
      case kCaptureIr:
        ir_sr = 0x1u | (status_sync ? (1u << kCaptureIrStatusBit) : 0u);
        break;
      case kShiftIr:
        ir_sr = (ir_sr >> 1) | (static_cast<uint32_t>(tdi) << (ir_len - 1));
        break;
      case kCaptureDr: capture_dr(core_o, core_oe, pad_i); break;
      case kShiftDr: shift_dr(tdi); break;
      default: break;
    }
    state = tap_next(current, tms);
    tlr = (state == kTestLogicReset);
    activity = !activity;
  }

  // tck falling edge.
  void fall() {
    if (state == kTestLogicReset) {
      load_ir_latch(params_.idcode_op);
      clear_update_latches();
    } else if (state == kUpdateIr) {
      load_ir_latch(ir_sr);
    } else if (state == kUpdateDr && bsr_selected()) {
      for (int pin = 0; pin < params_.n_bidir; ++pin) {
        upd_o[pin] = bsr[3 * pin];
        upd_oe[pin] = bsr[3 * pin + 1];
      }
    }
    tdo_oe = (state == kShiftIr || state == kShiftDr);
    if (state == kShiftIr) {
      tdo = (ir_sr & 1u) != 0;
    } else if (state == kShiftDr) {
      tdo = dr_low_bit();
    }
  }

  // Test-owned: EXTEST in the latch and the TAP not in Test-Logic-Reset.
  bool owned() const { return instr_extest && !tlr; }
  bool bsr_selected() const { return instr_sample || instr_extest; }

  TapState state = kTestLogicReset;
  bool tlr = true;
  bool activity = false;
  bool tdo = false;
  bool tdo_oe = false;
  // trst_n is low.
  bool trst_low = false;
  // evt_src's trst flag: trst_n low since the previous rising edge.
  bool trst_flag = false;
  // evt_src's two history flops, the two views of the previous rising edge:
  // tap_tlr as that edge sampled it, and Test-Logic-Reset as that edge left
  // the TAP. They have no reset and no defined value before the first tck
  // edge, which comes while the event FIFO's write side is still in reset.
  bool tlr_prev = false;
  bool tlr_after = false;
  // A trst_n assertion now is an entry that the next rising edge records.
  bool trst_makes_entry() const { return !(tlr_prev && tlr_after); }
  uint64_t rises = 0;
  uint32_t ir_sr = 0;
  uint32_t ir_value = 0;
  bool instr_bypass = false;
  bool instr_idcode = false;
  bool instr_sample = false;
  bool instr_extest = false;
  bool bypass_sr = false;
  uint32_t idcode_sr = 0;
  std::vector<uint8_t> bsr;
  std::vector<uint8_t> upd_o;
  std::vector<uint8_t> upd_oe;
  bool gt_sync1 = false;
  bool gt_sync2 = false;

  static constexpr int kCaptureIrStatusBit = 2;

 private:
  void load_ir_latch(uint32_t value) {
    ir_value = value & params_.bypass_op();
    instr_extest = (ir_value == params_.extest_op);
    instr_sample = (ir_value == params_.sample_op);
    instr_idcode = (ir_value == params_.idcode_op);
    instr_bypass = !(instr_extest || instr_sample || instr_idcode);
  }

  void clear_update_latches() {
    for (int pin = 0; pin < params_.n_bidir; ++pin) {
      upd_o[pin] = 0;
      upd_oe[pin] = 0;
    }
  }

  void capture_dr(const std::vector<uint8_t>& core_o, const std::vector<uint8_t>& core_oe,
                  const std::vector<uint8_t>& pad_i) {
    if (bsr_selected()) {
      for (int pin = 0; pin < params_.n_bidir; ++pin) {
        bsr[3 * pin] = core_o[pin];
        bsr[3 * pin + 1] = core_oe[pin];
        bsr[3 * pin + 2] = pad_i[pin];
      }
      for (int in = 0; in < params_.n_in; ++in) {
        bsr[3 * params_.n_bidir + in] = pad_i[params_.n_bidir + in];
      }
    } else if (instr_idcode) {
      idcode_sr = params_.idcode;
    } else {
      bypass_sr = false;
    }
  }

  void shift_dr(bool tdi) {
    if (bsr_selected()) {
      for (size_t cell = 0; cell + 1 < bsr.size(); ++cell) bsr[cell] = bsr[cell + 1];
      bsr.back() = tdi;
    } else if (instr_idcode) {
      idcode_sr = (idcode_sr >> 1) | (static_cast<uint32_t>(tdi) << 31);
    } else {
      bypass_sr = tdi;
    }
  }

  bool dr_low_bit() const {
    if (bsr_selected()) return bsr[0] != 0;
    if (instr_idcode) return (idcode_sr & 1u) != 0;
    return bypass_sr;
  }

  VoxParams params_;
};

}  // namespace vox
