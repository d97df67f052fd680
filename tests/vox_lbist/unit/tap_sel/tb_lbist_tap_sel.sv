// vox_lbist_tap_sel against the specification's selector: granted only with
// the target's TCK, TMS, TDI and trst_n the engine's, hand-back to the
// external pins, ext_tdo_oe gated while not EXT, tgt_trst_n never moved by
// the switch, no runt on tgt_tck; external TCK running, stopped low or high,
// ext_trst_n held low, rst_sys at random points.

module tb_lbist_tap_sel;
  // clk_sys edges at multiples of 20; stimulus changes at even times, checks
  // sample at odd times, so neither races the other.
  localparam int CLK_HALF = 10;
  localparam int STOP_CYCLES = 16;
  localparam int MIN_PHASE = 60;  // shortest ext half-period (3 cycles) used below

  logic clk_sys = 1'b0;
  always #CLK_HALF clk_sys = ~clk_sys;

  logic rst_sys = 1'b1;
  logic own_req = 1'b0;
  wire granted, released, not_ext;
  logic eng_tck = 1'b0, eng_tms = 1'b1, eng_tdi = 1'b0;
  logic eng_trst_rst = 1'b0, eng_trst_cmd = 1'b1;
  wire eng_trst_n = eng_trst_rst & eng_trst_cmd;
  logic ext_tck = 1'b0, ext_tms = 1'b0, ext_tdi = 1'b0, ext_trst_n = 1'b1;
  wire ext_tdo, ext_tdo_oe;
  wire tgt_tck, tgt_tms, tgt_tdi, tgt_trst_n;
  logic tgt_tdo = 1'b0, tgt_tdo_oe = 1'b0;
  int errors = 0, seed;

  vox_lbist_tap_sel #(
      .CLK_STOP_CYCLES(STOP_CYCLES)
  ) u_dut (
      .clk_sys   (clk_sys),
      .rst_sys   (rst_sys),
      .own_req   (own_req),
      .granted   (granted),
      .released  (released),
      .not_ext   (not_ext),
      .eng_tck   (eng_tck),
      .eng_tms   (eng_tms),
      .eng_tdi   (eng_tdi),
      .eng_trst_n(eng_trst_n),
      .ext_tck   (ext_tck),
      .ext_tms   (ext_tms),
      .ext_tdi   (ext_tdi),
      .ext_trst_n(ext_trst_n),
      .ext_tdo   (ext_tdo),
      .ext_tdo_oe(ext_tdo_oe),
      .tgt_tck   (tgt_tck),
      .tgt_tms   (tgt_tms),
      .tgt_tdi   (tgt_tdi),
      .tgt_trst_n(tgt_trst_n),
      .tgt_tdo   (tgt_tdo),
      .tgt_tdo_oe(tgt_tdo_oe)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) $display("FAIL t=%0t %s", $time, msg);
  endtask

  // ---------------------------------------------------------------- external tester
  // ext_mode 0 running, 1 stopped low, 2 stopped high.
  int ext_mode = 0, ext_half = 80;
  initial begin
    forever begin
      // A stop takes effect at the clock's next natural edge, so the tester's
      // own clock never has a short phase.
      if (ext_mode == 0 || ext_tck != (ext_mode == 2)) #(ext_half) ext_tck = ~ext_tck;
      else #2;
    end
  end
  // Other external pins and the target's TDO change at random even times.
  initial begin
    forever begin
      #(2 * $urandom_range(40, 3));
      case ($urandom_range(
          3
      ))
        0: ext_tms = ~ext_tms;
        1: ext_tdi = ~ext_tdi;
        2: tgt_tdo = ~tgt_tdo;
        default: tgt_tdo_oe = ~tgt_tdo_oe;
      endcase
    end
  end

  // ---------------------------------------------------------------- engine model
  // TCK from clk_sys flops, half-period eng_half cycles; stopped low on request.
  int eng_half = 4, eng_cnt = 0;
  bit eng_run = 0;
  always @(posedge clk_sys) begin
    if (rst_sys) begin
      eng_tck <= 1'b0;
      eng_tms <= 1'b1;
      eng_trst_rst <= 1'b0;
      eng_cnt = 0;
    end else begin
      eng_trst_rst <= 1'b1;
      if (eng_run || eng_tck) begin
        eng_cnt++;
        if (eng_cnt >= eng_half) begin
          eng_cnt = 0;
          eng_tck <= ~eng_tck;
          if (eng_tck) begin
            eng_tms <= eng_run ? 1'($urandom_range(1)) : 1'b1;
            eng_tdi <= 1'($urandom_range(1));
          end
        end
      end else begin
        eng_cnt = 0;
        eng_tms <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- checks
  logic rst_hold_m = 1'b1;  // the spec's rst_hold flop, loaded with rst_sys
  bit   model_valid = 0;  // after the first edge that sampled rst_sys
  bit   after_reset_ok = 0;  // the clock switch settled after the last rst_sys
  int   ext_trst_high_edges = 0;
  logic prev_granted = 0, prev_released = 1, prev_own = 0;
  always @(posedge clk_sys) begin
    if (model_valid && !rst_sys && !rst_hold_m) begin
      if (granted && !prev_granted) begin
        if (!prev_own) fail("granted without own_req");
        if (ext_trst_high_edges < 2) fail("granted before ext_trst_n was seen high twice");
        if (!eng_trst_n) fail("granted with the engine's trst_n low");
      end
      if (!granted && prev_granted && prev_own) fail("granted dropped while own_req high");
      if (released && !prev_released && prev_own) fail("released while own_req high");
      if (!released && prev_released && !prev_own) fail("left EXT without own_req");
      if (granted && released) fail("granted and released together");
      if (not_ext == released) fail($sformatf("not_ext %b with released %b", not_ext, released));
    end
    ext_trst_high_edges = ext_trst_n ? ext_trst_high_edges + 1 : 0;
    prev_granted = granted;
    prev_released = released;
    prev_own = own_req;
    if (rst_sys) model_valid <= 1;
    rst_hold_m <= rst_sys;
  end

  // Reset values: EXT, not granted, not ignoring, target TAP held in reset.
  always @(posedge clk_sys) begin
    #1;
    if (model_valid && rst_sys && rst_hold_m) begin
      if (!released || granted || not_ext) fail("reset: selector not in EXT");
      if (tgt_trst_n !== 1'b0) fail("reset: tgt_trst_n not low while rst_sys is sampled");
    end
  end

  // Combinational paths, sampled at odd times. An output change between two
  // samples with its sources unchanged is a select switch.
  logic [3:0] p_pin_src = '0, p_trst_src = '0;
  logic [1:0] p_pins = '0;
  logic p_trst = 1'b0, p_tgt_tck = 1'b0;
  int pin_switches = 0, trst_switches = 0;

  int tck_last_edge = 0, runts = 0;
  logic tck_prev = 0;
  initial begin
    #1;
    forever begin
      #2;
      if (ext_tdo !== tgt_tdo) fail("ext_tdo differs from tgt_tdo");
      if (model_valid) begin
        if (!released && ext_tdo_oe !== 1'b0) fail("ext_tdo_oe high while not EXT");
        if (released && !not_ext && ext_tdo_oe !== tgt_tdo_oe)
          fail("ext_tdo_oe differs from tgt_tdo_oe in EXT");
        if (rst_hold_m && tgt_trst_n !== 1'b0) fail("tgt_trst_n high with rst_hold");
        if (!rst_hold_m && ext_trst_n == eng_trst_n && tgt_trst_n !== ext_trst_n)
          fail("tgt_trst_n differs from both trst_n sources while they agree");
        if (tgt_trst_n !== p_trst && {ext_trst_n, eng_trst_n, rst_hold_m, 1'b0} == p_trst_src) begin
          trst_switches++;
          fail("tgt_trst_n moved without a change of its source (switched while a trst_n low)");
        end
        if ({tgt_tms, tgt_tdi} !== p_pins && {ext_tms, ext_tdi, eng_tms, eng_tdi} == p_pin_src &&
            after_reset_ok) begin
          pin_switches++;
          if (tgt_tck !== 1'b0 || p_tgt_tck !== 1'b0 || eng_tck !== 1'b0)
            fail("TMS/TDI select switched while the target's TCK was not stopped low");
        end
        p_trst_src = {ext_trst_n, eng_trst_n, rst_hold_m, 1'b0};
        p_pin_src = {ext_tms, ext_tdi, eng_tms, eng_tdi};
        p_trst = tgt_trst_n;
        p_pins = {tgt_tms, tgt_tdi};
        p_tgt_tck = tgt_tck;
        if (granted) begin
          if (tgt_tck !== eng_tck || tgt_tms !== eng_tms || tgt_tdi !== eng_tdi)
            fail("granted: target TCK/TMS/TDI not the engine's");
          if (!rst_hold_m && tgt_trst_n !== eng_trst_n)
            fail("granted: tgt_trst_n not the engine's");
        end
        if (released && !rst_hold_m) begin
          if (tgt_tms !== ext_tms || tgt_tdi !== ext_tdi) fail("EXT: tgt_tms/tdi not external");
          if (tgt_trst_n !== ext_trst_n) fail("EXT: tgt_trst_n not ext_trst_n");
          if (after_reset_ok && tgt_tck !== ext_tck) fail("EXT: tgt_tck not ext_tck");
        end
        // Runts: every tgt_tck phase at least the shorter input half-period
        // (kills and forces give longer ones); not checked around rst_sys.
        if (tgt_tck !== tck_prev) begin
          if (after_reset_ok && int'($time) - tck_last_edge < MIN_PHASE) begin
            runts++;
            fail($sformatf("tgt_tck phase of %0d time units", int'($time) - tck_last_edge));
          end
          tck_last_edge = int'($time);
          tck_prev = tgt_tck;
        end
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  int takes = 0, gives = 0, resets = 0, trst_stalls = 0;
  int mode_hist[3];

  task automatic cycles(input int n);
    repeat (n) @(posedge clk_sys);
  endtask

  task automatic set_ext_mode();
    ext_mode = $urandom_range(2);
    ext_half = 2 * $urandom_range(80, MIN_PHASE / 2);
    mode_hist[ext_mode]++;
  endtask

  task automatic hold_ext_trst_low(input int n);
    #(2 * $urandom_range(9, 1));
    ext_trst_n = 1'b0;
    trst_stalls++;
    cycles(n);
    #(2 * $urandom_range(9, 1));
    ext_trst_n = 1'b1;
  endtask

  task automatic do_reset();
    @(posedge clk_sys);
    #2 rst_sys = 1'b1;
    own_req = 1'b0;
    eng_run = 0;
    eng_trst_cmd = 1'b1;
    after_reset_ok = 0;
    resets++;
    cycles($urandom_range(8, 4));
    #2 rst_sys = 1'b0;
    cycles(STOP_CYCLES + 40);
    after_reset_ok = 1;
  endtask

  initial begin
    int rst_at;
    bit hold_low;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles(6);
    #2 rst_sys = 1'b0;
    cycles(STOP_CYCLES + 40);
    after_reset_ok = 1;
    for (int r = 0; r < 300; r++) begin
      // The external TAP works while EXT (checked continuously); the clock
      // mode at the start edge is one of running, stopped low, stopped high.
      set_ext_mode();
      cycles($urandom_range(STOP_CYCLES + 40, STOP_CYCLES + 10));
      rst_at = ($urandom_range(7) == 0) ? $urandom_range(4) : -1;
      // Take request (a clk_sys flop in the sequencer).
      @(posedge clk_sys);
      #2 own_req = 1'b1;
      if (rst_at == 0) begin
        cycles($urandom_range(40));
        do_reset();
        continue;
      end
      if ($urandom_range(3) == 0)
        fork
          hold_ext_trst_low($urandom_range(100, 1));
        join_none
      for (int t = 0; t < 2000 && !granted; t++) @(posedge clk_sys);
      if (!granted) begin
        fail("take did not complete");
        do_reset();
        continue;
      end
      takes++;
      // Owned: the engine runs (with a TRST pulse sometimes); the external
      // clock may change mode, its side is off.
      eng_half = $urandom_range(6, 4);
      eng_run  = 1;
      if ($urandom_range(1)) begin
        cycles($urandom_range(20));
        @(posedge clk_sys);
        #2 eng_trst_cmd = 1'b0;
        cycles(2 * eng_half * $urandom_range(3, 1));
        @(posedge clk_sys);
        #2 eng_trst_cmd = 1'b1;
      end
      if ($urandom_range(1)) set_ext_mode();
      if (rst_at == 1) begin
        cycles($urandom_range(100));
        do_reset();
        continue;
      end
      cycles($urandom_range(300, 20));
      // END done: TCK stopped low, tracker in TLR, then the give request drops.
      eng_run = 0;
      while (eng_tck) @(posedge clk_sys);
      hold_low = ($urandom_range(3) == 0);
      // ext_trst_n held low from before the give request: G_TRST must wait.
      if (hold_low) ext_trst_n = 1'b0;
      cycles($urandom_range(5, 1));
      @(posedge clk_sys);
      #2 own_req = 1'b0;
      if (hold_low) begin
        trst_stalls++;
        repeat ($urandom_range(
            100, 1
        )) begin
          @(posedge clk_sys);
          if (released) fail("hand-back completed while ext_trst_n held low");
        end
        #2 ext_trst_n = 1'b1;
      end
      if (rst_at == 2) begin
        cycles($urandom_range(30));
        do_reset();
        continue;
      end
      for (int t = 0; t < 2000 && !released; t++) @(posedge clk_sys);
      if (!released) begin
        fail("hand-back did not complete");
        do_reset();
        continue;
      end
      gives++;
      cycles(STOP_CYCLES + 30);
      while (!ext_trst_n) @(posedge clk_sys);
    end
    $display("INFO takes %0d gives %0d resets %0d ext_trst_n stalls %0d ext modes %0d/%0d/%0d",
             takes, gives, resets, trst_stalls, mode_hist[0], mode_hist[1], mode_hist[2]);
    $display("INFO TMS/TDI select switches seen %0d", pin_switches);
    if (takes < 200 || gives < 150) fail("too few takes or hand-backs");
    if (errors == 0) $display("PASS tb_lbist_tap_sel seed=%0d", seed);
    else $display("FAIL tb_lbist_tap_sel seed=%0d errors=%0d", seed, errors);
    $finish;
  end
  initial begin
    #400000000;
    $display("FAIL watchdog");
    $finish;
  end
endmodule
