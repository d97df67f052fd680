// Testbench reference code shared by the TCK-domain unit tests: the TAP
// next-state function and decodes of the specification's TAP controller table,
// shortest TMS paths between states, and random-vector helpers.

package tck_tb_pkg;

  `include "vox_scan_defs.vh"

  // Next state of the 16-state controller, one row of the specification's
  // next-state table per case.
  function automatic logic [3:0] tap_next(input logic [3:0] state, input logic tms);
    case (state)
      TAP_RESET:      return tms ? TAP_RESET : TAP_RUN_IDLE;
      TAP_RUN_IDLE:   return tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_DR:  return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  return tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_IR:  return tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:        return tms ? TAP_SELECT_DR : TAP_RUN_IDLE;  // TAP_UPDATE_IR
    endcase
  endfunction

  function automatic string tap_name(input logic [3:0] state);
    case (state)
      TAP_RESET:      return "Test-Logic-Reset";
      TAP_RUN_IDLE:   return "Run-Test/Idle";
      TAP_SELECT_DR:  return "Select-DR";
      TAP_CAPTURE_DR: return "Capture-DR";
      TAP_SHIFT_DR:   return "Shift-DR";
      TAP_EXIT1_DR:   return "Exit1-DR";
      TAP_PAUSE_DR:   return "Pause-DR";
      TAP_EXIT2_DR:   return "Exit2-DR";
      TAP_UPDATE_DR:  return "Update-DR";
      TAP_SELECT_IR:  return "Select-IR";
      TAP_CAPTURE_IR: return "Capture-IR";
      TAP_SHIFT_IR:   return "Shift-IR";
      TAP_EXIT1_IR:   return "Exit1-IR";
      TAP_PAUSE_IR:   return "Pause-IR";
      TAP_EXIT2_IR:   return "Exit2-IR";
      default:        return "Update-IR";
    endcase
  endfunction

  // Shortest TMS sequence from one state to another (breadth-first search
  // over tap_next). Bit i of tms_bits is the TMS value for the i-th edge;
  // the return value is the number of edges.
  function automatic int tap_path(input logic [3:0] from_state, input logic [3:0] to_state,
                                  output logic [31:0] tms_bits);
    int steps_to[16];
    logic [3:0] prev_state[16];
    logic prev_tms[16];
    logic [3:0] fifo[16];
    int head;
    int tail;
    logic [3:0] cur;
    logic [3:0] nxt;
    int len;
    tms_bits = '0;
    for (int s = 0; s < 16; s++) begin
      steps_to[s] = -1;
      prev_state[s] = '0;
      prev_tms[s] = 1'b0;
      fifo[s] = '0;
    end
    steps_to[from_state] = 0;
    fifo[0] = from_state;
    head = 0;
    tail = 1;
    while (head < tail) begin
      cur  = fifo[head];
      head = head + 1;
      for (int t = 0; t < 2; t++) begin
        nxt = tap_next(cur, t[0]);
        if (steps_to[nxt] < 0) begin
          steps_to[nxt] = steps_to[cur] + 1;
          prev_state[nxt] = cur;
          prev_tms[nxt] = t[0];
          fifo[tail] = nxt;
          tail = tail + 1;
        end
      end
    end
    len = steps_to[to_state];
    cur = to_state;
    for (int i = len - 1; i >= 0; i--) begin
      tms_bits[i] = prev_tms[cur];
      cur = prev_state[cur];
    end
    return len;
  endfunction

  // Instructions as the testbenches select them; the decode flags each one
  // sets are in the specification's instruction table.
  typedef enum int {
    INSTR_BYPASS = 0,
    INSTR_IDCODE = 1,
    INSTR_SAMPLE = 2,
    INSTR_EXTEST = 3
  } instr_e;

  function automatic string instr_name(input instr_e instr);
    case (instr)
      INSTR_BYPASS: return "BYPASS";
      INSTR_IDCODE: return "IDCODE";
      INSTR_SAMPLE: return "SAMPLE";
      default:      return "EXTEST";
    endcase
  endfunction

  function automatic instr_e random_instr();
    return instr_e'($urandom_range(0, 3));
  endfunction

  // Random even delay strictly inside a TCK phase, away from both edges. The
  // testbenches put edges on multiples of the half period and their own
  // sampling points on odd times, so nothing asynchronous races either.
  function automatic int inside_phase(input int half_period);
    return 2 * $urandom_range(1, half_period / 2 - 1);
  endfunction

endpackage
