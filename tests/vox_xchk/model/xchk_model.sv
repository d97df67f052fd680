// Cycle reference model of the whole vox_xchk block, written from its
// specification: skew line and its valid line, comparator and output
// precedence, stage-1 flops, leaky-bucket counter (disc_seen: the registered
// any-disagreement or a flag outside the check mask) and fault latch, the
// self-test injector shared by SELFTEST words and the sweep (busy, due, sweep
// pin and count), the check of the injected pin only, record slots with lost
// flags, the fixed-priority record register and the config rules
// (xchk_cfg_model). One call of edge_step is one clk_sys edge; pins are held
// in 256-bit vectors.

package xchk_model_pkg;
  import xchk_cfg_model_pkg::*;

  localparam int COUNT_MAX = 65535;
  localparam int HIST = 8;
  localparam bit [3:0] REC_MISMATCH = 4'd1;
  localparam bit [3:0] REC_FAULT = 4'd2;
  localparam bit [3:0] REC_ST_PASS = 4'd3;
  localparam bit [3:0] REC_ST_FAIL = 4'd4;
  localparam bit [3:0] REC_SWEEP = 4'd8;
  localparam int WAIT_MAX = 65535;
  localparam int SRC_BUCKET = 0;
  localparam int SRC_SELFTEST = 1;
  localparam int SRC_CFG = 2;
  localparam int NUM_SRC = 3;

  typedef bit [MAX_PINS-1:0] pins_t;

  function automatic int rec_source(bit [31:0] rec);
    case (rec[31:28])
      REC_MISMATCH, REC_FAULT: return SRC_BUCKET;
      REC_ST_PASS, REC_ST_FAIL, REC_SWEEP: return SRC_SELFTEST;
      default: return SRC_CFG;
    endcase
  endfunction

  class xchk_model;
    int n_pins, skew;
    pins_t mask;
    pins_t reset_o, reset_oe;
    xchk_cfg_model cfg;
    // Skew line: A by edge number, edges since the last rst_sys edge.
    pins_t hist_o[HIST], hist_oe[HIST];
    int edge_num;
    int since_rst;
    // Output flops, fault latch, counter.
    pins_t out_o, out_oe;
    bit fault;
    bit [1:0] cause;
    int count;
    // Stage-1 flops.
    bit st1_mis;
    pins_t st1_do, st1_doe, st1_bo, st1_boe;
    // Self-test masks (one-hot or zero; -1 = none), whether each is a sweep's.
    int inject_pin, check_pin;
    bit inject_sweep, check_sweep;
    int busy_left;  // edges ahead before which the injector is busy
    // Sweep: edges since the last sweep start or rst_sys (as seen in the
    // cycle before the next edge), the sweep pin, the count of completed
    // sweeps and whether a sweep check failed in the present sweep.
    int sweep_wait, sweep_pin, sweep_count;
    bit sweep_failed;
    // Record slots and lost flags; the selftest source's two slots carry
    // their entry order.
    bit mis_v, flt_v, st_v, sw_v, lost_b, lost_s;
    bit [31:0] mis_d, flt_d, st_d, sw_d;
    longint st_seq, sw_seq, seq;
    bit evt_v;
    bit [31:0] evt_d;
    // What the last edge did (for the tests' measurements).
    bit e_valid;
    pins_t e_disagree;  // disagreeing pins of a valid compare, injected pin left out
    int e_inject;
    bit e_force;
    bit e_latch;
    bit e_limit_hit, e_st_fail;
    bit e_st_check;
    bit e_st_pass;
    bit e_st_sweep;
    int e_st_pin;
    bit e_st_other;
    bit e_sweep_start, e_cmd_start;
    int e_start_pin;
    bit e_sweep_done;
    bit e_disc;
    pins_t e_safe_o, e_safe_oe;
    bit [31:0] made[$];  // records made at this edge, in age order
    int drops[NUM_SRC];
    int made_count[NUM_SRC];

    int n_sweep_starts, n_cmd_starts, n_sweeps_done, n_sweep_fails, n_cmd_fails;

    function new(int n, int s, pins_t rso, pins_t rsoe, int rw, int rl, int rp = 0);
      n_pins = n;
      skew   = s;
      mask   = '0;
      for (int p = 0; p < n; p++) mask[p] = 1'b1;
      reset_o = rso;
      reset_oe = rsoe;
      cfg = new(n, rso, rsoe, rw, rl, rp);
      edge_num = 0;
      since_rst = 0;
      do_reset();
    endfunction

    function void do_reset();
      cfg.reset();
      out_o = reset_o;
      out_oe = reset_oe;
      fault = 1'b0;
      cause = '0;
      count = 0;
      st1_mis = 1'b0;
      st1_do = '0;
      st1_doe = '0;
      st1_bo = '0;
      st1_boe = '0;
      inject_pin = -1;
      check_pin = -1;
      inject_sweep = 1'b0;
      check_sweep = 1'b0;
      busy_left = 0;
      // As if a sweep started at the reset edge.
      sweep_wait = 1;
      sweep_pin = 0;
      sweep_count = 0;
      sweep_failed = 1'b0;
      mis_v = 1'b0;
      flt_v = 1'b0;
      st_v = 1'b0;
      sw_v = 1'b0;
      lost_b = 1'b0;
      lost_s = 1'b0;
      evt_v = 1'b0;
      evt_d = '0;
      since_rst = 0;
    endfunction

    // The sweep is due in the cycle before the next edge.
    function bit sweep_due();
      return cfg.act_p != 0 && sweep_wait >= cfg.act_p;
    endfunction

    // The self-test's busy output: injector busy or the sweep due.
    function bit selftest_busy();
      return busy_left > 0 || sweep_due();
    endfunction

    function bit ready();
      return cfg.ready(selftest_busy());
    endfunction

    function int lowest(pins_t v);
      for (int p = 0; p < n_pins; p++) if (v[p]) return p;
      return -1;
    endfunction

    // The self-test check of the present stage-1 flags: the injected pin's
    // own flags only; other pins' flags are the counter's.
    function bit check_pass();
      return st1_do[check_pin] && st1_doe[check_pin];
    endfunction

    // A selftest-source record enters its slot or is dropped; lost follows
    // the source's flag.
    function void st_push(bit [31:0] rec, bit is_sweep);
      made.push_back(rec);
      made_count[SRC_SELFTEST]++;
      if (is_sweep ? !sw_v : !st_v) begin
        rec[27] = lost_s;
        lost_s  = 1'b0;
        seq++;
        if (is_sweep) begin
          sw_v   = 1'b1;
          sw_d   = rec;
          sw_seq = seq;
        end else begin
          st_v   = 1'b1;
          st_d   = rec;
          st_seq = seq;
        end
      end else begin
        lost_s = 1'b1;
        drops[SRC_SELFTEST]++;
      end
    endfunction

    function void edge_step(bit rst, pins_t a_o, pins_t a_oe, pins_t b_o, pins_t b_oe, bit s_valid,
                            bit [31:0] s_data, bit m_ready);
      pins_t a_do, a_doe, view_o, view_oe, x_o, x_oe, dis, inj, flagged;
      int c_new, src, pin, k;
      bit valid, limit_hit, st_fail, latch, force_safe, pending, pass, st_start, more;
      bit [19:0] value;
      bit [31:0] rec;
      int st_pin;
      bit had_cfg_rec, busy, due, sw_start, disc, offer_sweep;
      bit [1:0] new_cause;
      made.delete();
      hist_o[edge_num%HIST] = a_o & mask;
      hist_oe[edge_num%HIST] = a_oe & mask;
      a_do = hist_o[(edge_num+HIST-skew)%HIST];
      a_doe = hist_oe[(edge_num+HIST-skew)%HIST];
      edge_num++;
      e_valid = 1'b0;
      e_disagree = '0;
      e_inject = -1;
      e_force = 1'b0;
      e_latch = 1'b0;
      e_limit_hit = 1'b0;
      e_st_fail = 1'b0;
      e_st_check = 1'b0;
      e_st_pass = 1'b0;
      e_st_sweep = 1'b0;
      e_st_pin = -1;
      e_st_other = 1'b0;
      e_sweep_start = 1'b0;
      e_cmd_start = 1'b0;
      e_start_pin = -1;
      e_sweep_done = 1'b0;
      e_disc = 1'b0;
      e_safe_o = cfg.act_o;
      e_safe_oe = cfg.act_oe;
      if (rst) begin
        do_reset();
        return;
      end
      // Compare at this edge.
      valid = since_rst >= skew;
      inj   = '0;
      if (inject_pin >= 0) inj[inject_pin] = 1'b1;
      view_o = (a_do & ~inj) | (~b_o & inj);
      view_oe = (a_doe & ~inj) | (~b_oe & inj);
      x_o = (view_o ^ b_o) & mask;
      x_oe = (view_oe ^ b_oe) & mask;
      dis = x_o | x_oe;
      // Counter and latch act on the stage-1 flops of the previous compare:
      // the registered any-disagreement or a flag outside the check mask.
      flagged = (st1_do | st1_doe) & mask;
      if (check_pin >= 0) flagged[check_pin] = 1'b0;
      disc   = st1_mis || flagged != '0;
      e_disc = disc;
      if (disc) c_new = (count + cfg.act_w > COUNT_MAX) ? COUNT_MAX : count + cfg.act_w;
      else c_new = (count == 0) ? 0 : count - 1;
      limit_hit = c_new >= cfg.act_l;
      st_fail = 1'b0;
      pass = 1'b0;
      if (check_pin >= 0) begin
        pass = check_pass();
        st_fail = !pass;
      end
      latch = !fault && (limit_hit || st_fail);
      force_safe = fault || latch;
      e_valid = valid;
      e_disagree = valid ? (dis & ~inj) : '0;
      e_inject = inject_pin;
      e_force = force_safe;
      e_latch = latch;
      e_limit_hit = limit_hit;
      e_st_fail = st_fail;
      e_st_check = check_pin >= 0;
      e_st_pass = pass;
      e_st_sweep = check_sweep;
      e_st_pin = check_pin;
      e_st_other = flagged != '0;
      // Output flops.
      for (int p = 0; p < n_pins; p++) begin
        if (force_safe || (!inj[p] && (!valid || dis[p]))) begin
          out_o[p]  = cfg.act_o[p];
          out_oe[p] = cfg.act_oe[p];
        end else if (!inj[p]) begin
          out_o[p]  = b_o[p];
          out_oe[p] = b_oe[p];
        end
      end
      // Record register: take from the highest-priority full source.
      src = -1;
      offer_sweep = sw_v && (!st_v || sw_seq < st_seq);
      if (!evt_v || m_ready) begin
        if (mis_v || flt_v) src = SRC_BUCKET;
        else if (st_v || sw_v) src = SRC_SELFTEST;
        else if (cfg.rec_valid) src = SRC_CFG;
      end
      if (src >= 0) begin
        evt_v = 1'b1;
        case (src)
          SRC_BUCKET: begin
            evt_d = mis_v ? mis_d : flt_d;
            if (mis_v) mis_v = 1'b0;
            else flt_v = 1'b0;
          end
          SRC_SELFTEST: begin
            if (offer_sweep) begin
              evt_d = sw_d;
              sw_v  = 1'b0;
            end else begin
              evt_d = st_d;
              st_v  = 1'b0;
            end
          end
          default: evt_d = cfg.rec_data;
        endcase
      end else if (m_ready) evt_v = 1'b0;
      // Bucket records: MISMATCH (the older) then FAULT.
      pending = lost_b;
      if (disc && count == 0 && !fault) begin
        pin   = lowest(flagged);
        more  = 1'b0;
        value = '0;
        if (pin < 0) begin
          // Only mismatch_any: pin 0 with both flags 0.
          pin = 0;
          value[2] = st1_bo[0];
          value[3] = st1_boe[0];
        end else begin
          for (int p = pin + 1; p < n_pins; p++) if (flagged[p]) more = 1'b1;
          value[0] = st1_do[pin];
          value[1] = st1_doe[pin];
          value[2] = st1_bo[pin] ^ st1_do[pin];
          value[3] = st1_boe[pin] ^ st1_doe[pin];
        end
        value[4] = st1_bo[pin];
        value[5] = st1_boe[pin];
        value[6] = more;
        value[15:8] = 8'(pin);
        rec = {REC_MISMATCH, 1'b0, 7'(pin), value};
        made.push_back(rec);
        made_count[SRC_BUCKET]++;
        if (!mis_v) begin
          mis_v = 1'b1;
          mis_d = rec;
          mis_d[27] = pending;
          pending = 1'b0;
        end else begin
          pending = 1'b1;
          drops[SRC_BUCKET]++;
        end
      end
      if (latch) begin
        new_cause = {st_fail, limit_hit};
        rec = {REC_FAULT, 1'b0, 5'd0, new_cause, 4'd0, 16'(c_new)};
        made.push_back(rec);
        made_count[SRC_BUCKET]++;
        if (flt_v) $display("FAIL model: FAULT slot full at a latch");
        flt_v = 1'b1;
        flt_d = rec;
        flt_d[27] = pending;
        pending = 1'b0;
      end
      lost_b = pending;
      // Self-test records at the check edge: a commanded check always
      // reports, a sweep check only when it fails; the check of the last pin
      // in a sweep completes it (SWEEP record, the younger of the edge).
      if (check_pin >= 0) begin
        k = check_pin;
        value = '0;
        value[0] = st1_do[k];
        value[1] = st1_doe[k];
        value[2] = flagged != '0;
        value[3] = check_sweep;
        value[15:8] = 8'(k);
        if (!check_sweep) begin
          if (!pass) n_cmd_fails++;
          st_push({pass ? REC_ST_PASS : REC_ST_FAIL, 1'b0, 7'(k), value}, 1'b0);
        end else begin
          if (!pass) begin
            n_sweep_fails++;
            st_push({REC_ST_FAIL, 1'b0, 7'(k), value}, 1'b0);
          end
          if (k == n_pins - 1) begin
            sweep_count = (sweep_count + 1) % (1 << 20);
            n_sweeps_done++;
            e_sweep_done = 1'b1;
            st_push({REC_SWEEP, 1'b0, 6'd0, sweep_failed || !pass, 20'(sweep_count)}, 1'b1);
            sweep_failed = 1'b0;
          end else if (!pass) sweep_failed = 1'b1;
        end
      end
      // Starts: the sweep when due and the injector free; a SELFTEST from
      // the input register before this edge when neither busy nor due. The
      // sweep count READ sees the count before this edge.
      busy = busy_left > 0;
      due = sweep_due();
      sw_start = due && !busy;
      st_start = cfg.selftest_start(busy || due);
      st_pin = sw_start ? sweep_pin : cfg.selftest_pin();
      had_cfg_rec = cfg.rec_valid && src != SRC_CFG;
      value = 20'(sweep_count);
      if (e_sweep_done) value = 20'((sweep_count + (1 << 20) - 1) % (1 << 20));
      cfg.edge_step(1'b0, s_valid, s_data, src == SRC_CFG, fault, force_safe, cause, count,
                    busy || due, int'(value));
      if (busy_left > 0) busy_left--;
      if (st_start || sw_start) busy_left = SELFTEST_BUSY_EDGES;
      if (sw_start) begin
        sweep_wait = 1;
        sweep_pin  = (sweep_pin == n_pins - 1) ? 0 : sweep_pin + 1;
        n_sweep_starts++;
      end else if (sweep_wait < WAIT_MAX) sweep_wait++;
      if (st_start) n_cmd_starts++;
      if (st_start && sw_start) $display("FAIL model: a commanded and a sweep start at one edge");
      e_sweep_start = sw_start;
      e_cmd_start   = st_start;
      e_start_pin   = (st_start || sw_start) ? st_pin : -1;
      if (cfg.rec_valid && !had_cfg_rec) begin
        made.push_back(cfg.rec_data);
        made_count[SRC_CFG]++;
      end
      // Self-test masks.
      check_pin = inject_pin;
      check_sweep = inject_sweep;
      inject_pin = (st_start || sw_start) ? st_pin : -1;
      inject_sweep = sw_start;
      // Stage-1 flops.
      st1_mis = valid && ((dis & ~inj) != '0);
      st1_do = valid ? x_o : (x_o & inj);
      st1_doe = valid ? x_oe : (x_oe & inj);
      st1_bo = b_o & mask;
      st1_boe = b_oe & mask;
      // Counter and latch.
      count = c_new;
      if (latch) begin
        fault = 1'b1;
        cause = new_cause;
      end
      if (since_rst < HIST) since_rst++;
    endfunction
  endclass

endpackage
