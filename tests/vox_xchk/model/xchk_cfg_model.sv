// Reference model of vox_xchk's configuration rules, written from the
// specification's configuration section: the word checks and their order,
// shadow and active sets (safe set, MISMATCH_WEIGHT, FAULT_LIMIT,
// SELFTEST_PERIOD), poison, COMMIT, DISCARD, READ (the sweep count too),
// SELFTEST and the input and record registers with s_cfg_ready. Used by the config unit test
// and by the top-level model; pins are held in 256-bit vectors.

package xchk_cfg_model_pkg;

  localparam int MAX_PINS = 256;
  localparam bit [7:0] IDX_SAFE_O = 8'h00;
  localparam bit [7:0] IDX_SAFE_OE = 8'h10;
  localparam bit [7:0] IDX_WEIGHT = 8'h20;
  localparam bit [7:0] IDX_LIMIT = 8'h21;
  localparam bit [7:0] IDX_PERIOD = 8'h22;
  localparam bit [7:0] IDX_STATUS = 8'h30;
  localparam bit [7:0] IDX_COMMIT_COUNT = 8'h31;
  localparam bit [7:0] IDX_COUNT = 8'h32;
  localparam bit [7:0] IDX_SWEEP_COUNT = 8'h33;
  localparam bit [7:0] IDX_COMMIT = 8'h40;
  localparam bit [7:0] IDX_DISCARD = 8'h41;
  localparam bit [7:0] IDX_SELFTEST = 8'h42;
  localparam bit [3:0] REC_COMMIT = 4'd5;
  localparam bit [3:0] REC_CFG_ERROR = 4'd6;
  localparam bit [3:0] REC_READBACK = 4'd7;
  localparam int ERR_BAD_INDEX = 1;
  localparam int ERR_BAD_VALUE = 2;
  localparam int ERR_BELOW_MIN = 3;
  localparam int ERR_LOCKED = 4;
  localparam int ERR_POISONED = 5;
  localparam int ERR_LIMIT_BELOW_WEIGHT = 6;
  localparam int ERR_SELFTEST_BUSY = 7;
  localparam int NUM_CODES = 8;
  // A SELFTEST applied at edge a makes the self-test busy for the edges
  // a + 1 .. a + SELFTEST_BUSY_EDGES (through four edges after its check).
  localparam int SELFTEST_BUSY_EDGES = 6;
  // Smallest nonzero SELFTEST_PERIOD (1 .. 6 is code 3).
  localparam int SELFTEST_MIN_PERIOD = 7;

  class xchk_cfg_model;
    int n_pins;
    int n_banks;
    bit [MAX_PINS-1:0] reset_o, reset_oe;
    int reset_weight, reset_limit, reset_period;
    // Active and shadow sets.
    bit [MAX_PINS-1:0] act_o, act_oe, sh_o, sh_oe;
    int act_w, act_l, sh_w, sh_l, act_p, sh_p;
    bit poison;
    int commit_count;
    // Input register, record register, accept enable.
    bit in_valid;
    bit [31:0] in_word;
    bit rec_valid;
    bit [31:0] rec_data;
    bit accept_en;
    // What the last edge did, for the tests' counts.
    int last_code;
    bit last_commit;
    bit last_applied;
    int code_count[NUM_CODES];
    int commits_refused_locked;

    function new(int n, bit [MAX_PINS-1:0] rso, bit [MAX_PINS-1:0] rsoe, int rw, int rl,
                 int rp = 0);
      n_pins = n;
      n_banks = (n + 15) / 16;
      reset_o = rso;
      reset_oe = rsoe;
      reset_weight = rw;
      reset_limit = rl;
      reset_period = rp;
      reset();
    endfunction

    function void reset();
      act_o = reset_o;
      act_oe = reset_oe;
      act_w = reset_weight;
      act_l = reset_limit;
      act_p = reset_period;
      sh_o = reset_o;
      sh_oe = reset_oe;
      sh_w = reset_weight;
      sh_l = reset_limit;
      sh_p = reset_period;
      poison = 1'b0;
      commit_count = 0;
      in_valid = 1'b0;
      in_word = '0;
      rec_valid = 1'b0;
      rec_data = '0;
      accept_en = 1'b0;
    endfunction

    // Pins of bank b that exist.
    function bit [15:0] bank_mask(int b);
      bit [15:0] m = '0;
      for (int i = 0; i < 16; i++) if (16 * b + i < n_pins) m[i] = 1'b1;
      return m;
    endfunction

    function bit [15:0] get_bank(bit [MAX_PINS-1:0] v, int b);
      return v[16*b+:16] & bank_mask(b);
    endfunction

    // Codes 1 to 3: the checks that depend on the word alone (0 = none).
    function int word_code(bit [31:0] w);
      bit [7:0] idx = w[31:24];
      bit [23:0] v = w[23:0];
      bit [5:0] field = idx[5:0];
      bit shadow = idx[6];
      bit legal;
      if (idx[7]) begin
        legal = (field < 8'h10 && field < n_banks) ||
            (field >= 8'h10 && field < 8'h20 && field - 8'h10 < n_banks) ||
            field == IDX_WEIGHT || field == IDX_LIMIT || field == IDX_PERIOD ||
            (!shadow && field >= IDX_STATUS && field <= IDX_SWEEP_COUNT);
        if (!legal) return ERR_BAD_INDEX;
        if (v != 0) return ERR_BAD_VALUE;
        return 0;
      end
      if (idx < 8'h10 || (idx >= 8'h10 && idx < 8'h20)) begin
        if (idx % 16 >= n_banks) return ERR_BAD_INDEX;
        if (v[23:16] != 0 || (v[15:0] & ~bank_mask(idx % 16)) != 0) return ERR_BAD_VALUE;
        return 0;
      end
      case (idx)
        IDX_WEIGHT: begin
          if (v[23:8] != 0) return ERR_BAD_VALUE;
          if (v[7:0] == 0) return ERR_BELOW_MIN;
          return 0;
        end
        IDX_LIMIT: begin
          if (v[23:16] != 0) return ERR_BAD_VALUE;
          if (v[15:0] == 0) return ERR_BELOW_MIN;
          return 0;
        end
        IDX_PERIOD: begin
          if (v[23:16] != 0) return ERR_BAD_VALUE;
          if (v[15:0] != 0 && v[15:0] < SELFTEST_MIN_PERIOD) return ERR_BELOW_MIN;
          return 0;
        end
        IDX_COMMIT, IDX_DISCARD: return (v != 0) ? ERR_BAD_VALUE : 0;
        IDX_SELFTEST: return (v[23:8] != 0 || v[7:0] >= n_pins) ? ERR_BAD_VALUE : 0;
        default: return ERR_BAD_INDEX;
      endcase
    endfunction

    // busy: the self-test is busy at the edge that would apply w.
    function bit makes_record(bit [31:0] w, bit busy);
      if (w[31]) return 1'b1;
      if (w[31:24] == IDX_COMMIT) return 1'b1;
      if (w[31:24] == IDX_SELFTEST && word_code(w) == 0) return busy;
      return word_code(w) != 0;
    endfunction

    function bit ready(bit busy);
      return accept_en && !rec_valid && !(in_valid && makes_record(in_word, busy));
    endfunction

    // The self-test start the input register presents (an accepted SELFTEST
    // while the self-test is not busy).
    function bit selftest_start(bit busy);
      return in_valid && in_word[31:24] == IDX_SELFTEST && word_code(in_word) == 0 && !busy;
    endfunction

    function int selftest_pin();
      return int'(in_word[7:0]);
    endfunction

    function int fault_level();
      return act_l - act_w;
    endfunction

    function bit [31:0] make_rec(bit [3:0] rtype, bit [6:0] tag, bit [19:0] value);
      return {rtype, 1'b0, tag, value};
    endfunction

    // The READ value of a legal field.
    function bit [19:0] read_value(bit [7:0] idx, bit fault, bit [1:0] cause, int count,
                                   int sweep_count);
      bit [5:0] field = idx[5:0];
      bit shadow = idx[6];
      if (field < 8'h10) return 20'(get_bank(shadow ? sh_o : act_o, field));
      if (field < 8'h20) return 20'(get_bank(shadow ? sh_oe : act_oe, field - 8'h10));
      case (field)
        IDX_WEIGHT: return 20'(shadow ? sh_w : act_w);
        IDX_LIMIT: return 20'(shadow ? sh_l : act_l);
        IDX_PERIOD: return 20'(shadow ? sh_p : act_p);
        IDX_SWEEP_COUNT: return 20'(sweep_count);
        IDX_STATUS: return {16'd0, cause[1], cause[0], poison, fault};
        IDX_COMMIT_COUNT: return 20'(commit_count);
        default: return 20'(count);
      endcase
    endfunction

    // One edge. rec_taken: the record register is handed over at this edge.
    // fault, force_safe (together the lock), cause, count and busy are the
    // values in the cycle before the edge; busy is the self-test's busy
    // output (the injector busy or the sweep due), sweep_count the count of
    // the last completed sweep.
    function void edge_step(bit rst, bit s_valid, bit [31:0] s_data, bit rec_taken, bit fault,
                            bit force_safe, bit [1:0] cause, int count, bit busy,
                            int sweep_count = 0);
      bit hs;
      bit [31:0] w;
      bit [7:0] idx;
      int code;
      bit new_rec;
      bit [31:0] rec;
      last_code = 0;
      last_commit = 1'b0;
      last_applied = 1'b0;
      if (rst) begin
        reset();
        return;
      end
      hs = s_valid && ready(busy);
      if (rec_taken) rec_valid = 1'b0;
      new_rec = 1'b0;
      if (in_valid) begin
        last_applied = 1'b1;
        w = in_word;
        idx = w[31:24];
        code = word_code(w);
        if (idx[7]) begin
          new_rec = 1'b1;
          if (code != 0) begin
            rec = make_rec(REC_CFG_ERROR, idx[6:0], 20'(code));
            poison = 1'b1;
          end else
            rec = make_rec(
                REC_READBACK, idx[6:0], read_value(idx, fault, cause, count, sweep_count)
            );
        end else if (code != 0) begin
          new_rec = 1'b1;
          rec = make_rec(REC_CFG_ERROR, idx[6:0], 20'(code));
          poison = 1'b1;
        end else begin
          case (idx)
            IDX_COMMIT: begin
              new_rec = 1'b1;
              if (poison) begin
                code   = ERR_POISONED;
                sh_o   = act_o;
                sh_oe  = act_oe;
                sh_w   = act_w;
                sh_l   = act_l;
                sh_p   = act_p;
                poison = 1'b0;
              end else if (fault || force_safe) begin
                code = ERR_LOCKED;
                commits_refused_locked++;
              end else if (sh_l < sh_w) code = ERR_LIMIT_BELOW_WEIGHT;
              if (code != 0) rec = make_rec(REC_CFG_ERROR, idx[6:0], 20'(code));
              else begin
                act_o = sh_o;
                act_oe = sh_oe;
                act_w = sh_w;
                act_l = sh_l;
                act_p = sh_p;
                commit_count = (commit_count + 1) % (1 << 20);
                last_commit = 1'b1;
                rec = make_rec(REC_COMMIT, 7'd0, 20'(commit_count));
              end
            end
            IDX_DISCARD: begin
              sh_o   = act_o;
              sh_oe  = act_oe;
              sh_w   = act_w;
              sh_l   = act_l;
              sh_p   = act_p;
              poison = 1'b0;
            end
            IDX_SELFTEST:
            if (busy) begin
              // Well formed but refused: no poison, no injection.
              code = ERR_SELFTEST_BUSY;
              new_rec = 1'b1;
              rec = make_rec(REC_CFG_ERROR, idx[6:0], 20'(code));
            end
            IDX_WEIGHT: sh_w = int'(w[7:0]);
            IDX_LIMIT:  sh_l = int'(w[15:0]);
            IDX_PERIOD: sh_p = int'(w[15:0]);
            default: begin
              if (idx < 8'h10) sh_o[16*idx+:16] = w[15:0];
              else sh_oe[16*(idx-8'h10)+:16] = w[15:0];
            end
          endcase
        end
        last_code = code;
        code_count[code]++;
      end
      if (new_rec) begin
        if (rec_valid) $display("FAIL cfg model: record register full when a record is made");
        rec_valid = 1'b1;
        rec_data  = rec;
      end
      in_valid  = hs;
      in_word   = s_data;
      accept_en = 1'b1;
    endfunction
  endclass

  // A random config word: mostly legal, one kind in five a rejected word of
  // some kind (every code 1 to 3 cause). bad_pct sets the share of rejected
  // words; period_pct the share of legal words that write SELFTEST_PERIOD
  // (0, or 7 to max_period, which turns the sweep on once committed).
  function automatic bit [31:0] rand_cfg_word(int n_pins, int bad_pct, int period_pct = 0,
                                              int max_period = 2000);
    int n_banks = (n_pins + 15) / 16;
    int b = $urandom_range(n_banks - 1);
    bit [15:0] m = '0;
    bit [7:0] f;
    for (int i = 0; i < 16; i++) if (16 * b + i < n_pins) m[i] = 1'b1;
    if ($urandom_range(99) < bad_pct) begin
      case ($urandom_range(
          17
      ))
        0, 1:
        if (n_banks >= 16) return {8'h23 + 8'($urandom_range(12)), 24'($urandom)};
        else if ($urandom_range(1))
          return {8'(n_banks + $urandom_range(15 - n_banks)), 24'($urandom) & 24'hFFFF};
        else return {8'h10 + 8'(n_banks + $urandom_range(15 - n_banks)), 24'($urandom) & 24'hFFFF};
        2: return {8'(b), 8'($urandom_range(255, 1)), 16'($urandom) & m};
        3:
        return (n_pins % 16 != 0) ? {8'(n_banks - 1), 8'd0, 16'($urandom) | ~16'((1 << (n_pins % 16)) - 1)} :
                                       {8'h10 + 8'(b), 8'($urandom_range(
            255, 1
        )), 16'd0};
        4: return {IDX_WEIGHT, 24'd0};
        5: return {IDX_LIMIT, 24'd0};
        6: return {IDX_WEIGHT, 16'($urandom_range(65535, 1)), 8'($urandom)};
        7: return {IDX_LIMIT, 8'($urandom_range(255, 1)), 16'($urandom)};
        8: return {IDX_COMMIT, 24'($urandom_range(16777215, 1))};
        9: return {IDX_DISCARD, 24'(1 << $urandom_range(23))};
        10: return {IDX_SELFTEST, 16'd0, 8'($urandom_range(255, n_pins))};
        11: return {IDX_SELFTEST, 16'($urandom_range(65535, 1)), 8'($urandom_range(n_pins - 1))};
        12: return {8'h30 + 8'($urandom_range(3)), 24'($urandom)};
        13: return {8'hF0 + 8'($urandom_range(3)), 24'd0};
        14: begin
          // READ of an unknown field
          f = 8'($urandom_range(63));
          if (f < 8'h20) f = 8'h23 + 8'($urandom_range(12));
          if (f >= 8'h30 && f <= 8'h33) f = 8'h34;
          return {2'b10, f[5:0], 24'd0};
        end
        15: return {8'h80 + 8'($urandom_range(1) ? 8'h20 : 8'h30), 24'(1 << $urandom_range(23))};
        16:
        if ($urandom_range(2) == 0) return {8'h23 + 8'($urandom_range(12)), 24'($urandom)};
        else if ($urandom_range(1))
          return {IDX_PERIOD, 8'd0, 16'($urandom_range(SELFTEST_MIN_PERIOD - 1, 1))};
        else return {IDX_PERIOD, 8'($urandom_range(255, 1)), 16'($urandom)};
        default: begin
          // unknown write index 0x33..0x3F, 0x43..0x7F
          f = $urandom_range(1) ? 8'h33 + 8'($urandom_range(12)) : 8'h43 + 8'($urandom_range(60));
          return {f, 24'($urandom)};
        end
      endcase
    end
    if ($urandom_range(99) < period_pct)
      return {
        IDX_PERIOD,
        8'd0,
        16'($urandom_range(1) ? 0 : $urandom_range(max_period, SELFTEST_MIN_PERIOD))
      };
    case ($urandom_range(
        11
    ))
      0, 1: return {8'(b), 8'd0, 16'($urandom) & m};
      2, 3: return {8'h10 + 8'(b), 8'd0, 16'($urandom) & m};
      4:
      return {
        IDX_WEIGHT, 16'd0, 8'($urandom_range(1) ? $urandom_range(8, 1) : $urandom_range(255, 1))
      };
      5:
      return {
        IDX_LIMIT, 8'd0, 16'($urandom_range(1) ? $urandom_range(64, 1) : $urandom_range(65535, 1))
      };
      6, 7: return {IDX_COMMIT, 24'd0};
      8: return {IDX_DISCARD, 24'd0};
      9: return {IDX_SELFTEST, 16'd0, 8'($urandom_range(n_pins - 1))};
      default: begin
        // READ of a legal field, active or shadow
        case ($urandom_range(
            5
        ))
          0: f = 8'(b);
          1: f = 8'h10 + 8'(b);
          2: f = IDX_WEIGHT;
          3: f = IDX_LIMIT;
          4: f = IDX_PERIOD;
          default: f = IDX_STATUS + 8'($urandom_range(3));
        endcase
        if (f < IDX_STATUS && $urandom_range(1)) return {2'b11, f[5:0], 24'd0};
        return {2'b10, f[5:0], 24'd0};
      end
    endcase
  endfunction

endpackage
