// IEEE 1149.1 TAP controller reference: state codes and next-state function,
// written from doc/spec.rst (TAP controller table). Shared by the top-level
// model, the harness and the sigrok comparison.
#pragma once
#include <cstdint>

namespace vox {

enum TapState : uint8_t {
  kExit2Dr = 0x0, kExit1Dr = 0x1, kShiftDr = 0x2, kPauseDr = 0x3,
  kSelectIr = 0x4, kUpdateDr = 0x5, kCaptureDr = 0x6, kSelectDr = 0x7,
  kExit2Ir = 0x8, kExit1Ir = 0x9, kShiftIr = 0xA, kPauseIr = 0xB,
  kRunIdle = 0xC, kUpdateIr = 0xD, kCaptureIr = 0xE, kTestLogicReset = 0xF,
};

inline TapState tap_next(TapState state, bool tms) {
  switch (state) {
    case kTestLogicReset: return tms ? kTestLogicReset : kRunIdle;
    case kRunIdle: return tms ? kSelectDr : kRunIdle;
    case kSelectDr: return tms ? kSelectIr : kCaptureDr;
    case kCaptureDr: return tms ? kExit1Dr : kShiftDr;
    case kShiftDr: return tms ? kExit1Dr : kShiftDr;
    case kExit1Dr: return tms ? kUpdateDr : kPauseDr;
    case kPauseDr: return tms ? kExit2Dr : kPauseDr;
    case kExit2Dr: return tms ? kUpdateDr : kShiftDr;
    case kUpdateDr: return tms ? kSelectDr : kRunIdle;
    case kSelectIr: return tms ? kTestLogicReset : kCaptureIr;
    case kCaptureIr: return tms ? kExit1Ir : kShiftIr;
    case kShiftIr: return tms ? kExit1Ir : kShiftIr;
    case kExit1Ir: return tms ? kUpdateIr : kPauseIr;
    case kPauseIr: return tms ? kExit2Ir : kPauseIr;
    case kExit2Ir: return tms ? kUpdateIr : kShiftIr;
    case kUpdateIr: return tms ? kSelectDr : kRunIdle;
  }
  return kTestLogicReset;
}

// Names as sigrok's jtag decoder prints them.
inline const char* tap_state_name(TapState state) {
  switch (state) {
    case kTestLogicReset: return "TEST-LOGIC-RESET";
    case kRunIdle: return "RUN-TEST/IDLE";
    case kSelectDr: return "SELECT-DR-SCAN";
    case kCaptureDr: return "CAPTURE-DR";
    case kShiftDr: return "SHIFT-DR";
    case kExit1Dr: return "EXIT1-DR";
    case kPauseDr: return "PAUSE-DR";
    case kExit2Dr: return "EXIT2-DR";
    case kUpdateDr: return "UPDATE-DR";
    case kSelectIr: return "SELECT-IR-SCAN";
    case kCaptureIr: return "CAPTURE-IR";
    case kShiftIr: return "SHIFT-IR";
    case kExit1Ir: return "EXIT1-IR";
    case kPauseIr: return "PAUSE-IR";
    case kExit2Ir: return "EXIT2-IR";
    case kUpdateIr: return "UPDATE-IR";
  }
  return "?";
}

}  // namespace vox
