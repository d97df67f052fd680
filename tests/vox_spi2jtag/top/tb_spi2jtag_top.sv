// Top-level test of vox_spi2jtag against doc/vox_spi2jtag.rst: an SPI host
// model (modes 0 and 3, several SCLK ratios, random gaps) and a frame model
// written from the specification check every MISO byte, the MISO timing and
// the records; a vox_scan behind the block is run through command frames.

module tb_spi2jtag_top;

  localparam int CLK_HALF = 5;
  localparam int CYC = 2 * CLK_HALF;
  localparam logic [31:0] SCAN_IDCODE = 32'h1B5C_A0C3;
  localparam int N_BIDIR = 16;
  localparam int N_IN = 4;
  localparam int N_CELLS = 3 * N_BIDIR + N_IN;
  localparam int STALL_CYCLES = 200;
  localparam longint WATCHDOG_CYCLES = 6_000_000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int FIFO_DEPTH = 32;
  // Engine command words (doc/vox_jtag_master.rst).
  localparam logic [3:0] TAP_TLR = 4'hF;
  localparam logic [3:0] TAP_RTI = 4'hC;
  localparam logic [3:0] TAP_SHIFT_DR = 4'h2;
  localparam logic [3:0] TAP_SHIFT_IR = 4'hA;
  localparam logic [4:0] IR_IDCODE = 5'b00001;
  localparam logic [4:0] IR_SAMPLE = 5'b00010;
  localparam logic [4:0] IR_EXTEST = 5'b00110;
  localparam logic [4:0] IR_BYPASS = 5'b11111;
  // Frame opcodes and error codes of the specification.
  localparam logic [6:0] OP_NOP = 7'h01;
  localparam logic [6:0] OP_WRITE_CMD = 7'h02;
  localparam logic [6:0] OP_READ_TDO = 7'h03;
  localparam logic [6:0] OP_STATUS = 7'h04;
  localparam logic [6:0] OP_WRITE_REG = 7'h05;
  localparam logic [6:0] OP_READ_REG = 7'h06;
  localparam int E_NONE = 0;
  localparam int E_EMPTY = 1;
  localparam int E_TIMEOUT = 2;
  localparam int E_BAD_OP = 3;
  localparam int E_LENGTH = 4;
  localparam int E_CRC = 5;
  localparam int E_CMD_FULL = 6;
  localparam int E_TDO_SHORT = 7;
  localparam int E_ENGINE = 8;

  typedef logic [7:0] bytes_t[$];
  typedef logic [31:0] words_t[$];
  bytes_t no_bytes;
  words_t no_words;

  // ------------------------------------------------------------------ DUT and target
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic scan_rst = 1'b1;
  logic sclk = 1'b0;
  logic cs_n = 1'b1;
  logic mosi = 1'b0;
  wire miso;
  wire miso_oe;
  wire irq;
  wire m_evt_valid;
  logic m_evt_ready = 1'b1;
  wire [31:0] m_evt_data;
  wire tck;
  wire tms;
  wire tdi;
  wire trst_n;
  wire scan_tdo;
  wire scan_tdo_oe;
  logic [N_BIDIR-1:0] core_o = '0;
  logic [N_BIDIR-1:0] core_oe = '0;
  logic [N_BIDIR+N_IN-1:0] pad_i = '0;
  wire [N_BIDIR-1:0] pad_o;
  wire [N_BIDIR-1:0] pad_oe;
  wire guard_tripped;

  vox_spi2jtag u_dut (
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .sclk       (sclk),
      .cs_n       (cs_n),
      .mosi       (mosi),
      .miso       (miso),
      .miso_oe    (miso_oe),
      .irq        (irq),
      .m_evt_valid(m_evt_valid),
      .m_evt_ready(m_evt_ready),
      .m_evt_data (m_evt_data),
      .tck        (tck),
      .tms        (tms),
      .tdi        (tdi),
      .trst_n     (trst_n),
      .tdo        (scan_tdo)
  );

  // Power-up: the board resets the target (trst_n and rst_sys, TCK cycles
  // with TMS = 1 under reset, as vox_scan's integration rules ask) before the
  // block owns the TAP; the hand-over is made with trst_n low and TCK low.
  bit   por_done = 1'b0;
  logic por_tck = 1'b0;
  wire  scan_tck = por_done ? tck : por_tck;
  wire  scan_tms = por_done ? tms : 1'b1;
  wire  scan_tdi = por_done ? tdi : 1'b1;
  // trst_n reaches the target a tenth of a cycle after the edge (a pad
  // delay): a variable with a declared start value, so that time 0 shows the
  // target no release.
  logic por_trst_n = 1'b1;
  logic scan_trst_n = 1'b1;
  always @(posedge clk_sys) begin
    #1;
    scan_trst_n = por_done ? trst_n : por_trst_n;
  end
  vox_scan #(
      .STALL_CYCLES(STALL_CYCLES)
  ) u_scan (
      .tck          (scan_tck),
      .trst_n       (scan_trst_n),
      .tms          (scan_tms),
      .tdi          (scan_tdi),
      .tdo          (scan_tdo),
      .tdo_oe       (scan_tdo_oe),
      .clk_sys      (clk_sys),
      .rst_sys      (scan_rst),
      .core_o       (core_o),
      .core_oe      (core_oe),
      .core_i       (),
      .pad_o        (pad_o),
      .pad_oe       (pad_oe),
      .pad_i        (pad_i),
      .s_cfg_valid  (1'b0),
      .s_cfg_ready  (),
      .s_cfg_data   (32'h0),
      .m_evt_valid  (),
      .m_evt_ready  (1'b1),
      .m_evt_data   (),
      .guard_tripped(guard_tripped)
  );

  always #(CLK_HALF) clk_sys = ~clk_sys;

  // ------------------------------------------------------------------ bookkeeping
  int errors = 0;
  longint posedges = 0;
  string test_name = "link";
  int n_frames = 0;
  int n_bytes_checked = 0;
  int n_miso_edges = 0;
  int n_records = 0;
  int n_reads_dropped = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t cyc=%0d %s", $time, posedges, msg);
  endtask

  always @(posedge clk_sys) begin
    posedges++;
    if (posedges > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", posedges);
      $finish;
    end
  end

  task automatic tick(input int n);
    repeat (n) @(posedge clk_sys);
  endtask

  // ------------------------------------------------------------------ CRC8H2F
  function automatic logic [7:0] crc_step(input logic [7:0] crc, input logic bit_in);
    logic feedback;
    feedback = crc[7] ^ bit_in;
    return {crc[6:0], 1'b0} ^ (feedback ? 8'h2F : 8'h00);
  endfunction

  function automatic logic [7:0] crc_byte(input logic [7:0] crc, input logic [7:0] data);
    logic [7:0] value;
    value = crc;
    for (int i = 7; i >= 0; i--) value = crc_step(value, data[i]);
    return value;
  endfunction

  // The register after every byte, from the initial value 0xFF.
  function automatic logic [7:0] crc_reg(input bytes_t data);
    logic [7:0] value;
    value = 8'hFF;
    foreach (data[i]) value = crc_byte(value, data[i]);
    return value;
  endfunction

  function automatic logic [7:0] crc_of(input bytes_t data);
    return crc_reg(data) ^ 8'hFF;
  endfunction

  task automatic run_crc();
    bytes_t data;
    bytes_t frame_bytes;
    logic [7:0] reg_after[$];
    logic [7:0] value;
    string check_text;
    check_text = "123456789";
    data = {};
    for (int i = 0; i < check_text.len(); i++) data.push_back(8'(check_text[i]));
    if (crc_of(data) !== 8'hDF) fail($sformatf("CRC check value %02x, not DF", crc_of(data)));
    // Worked example: register after each byte of a WRITE_REG TCK_HALF = 32.
    data = '{8'h05, 8'h00, 8'h00, 8'h00, 8'h00, 8'h20};
    reg_after = '{8'hD1, 8'h84, 8'h5F, 8'hD2, 8'hF5, 8'h38};
    value = 8'hFF;
    foreach (data[i]) begin
      value = crc_byte(value, data[i]);
      if (value !== reg_after[i]) fail($sformatf("CRC example byte %0d: %02x", i, value));
    end
    if (crc_of(data) !== 8'hC7) fail("CRC example frame byte not C7");
    if (crc_of('{8'h01}) !== 8'h92) fail("NOP CRC not 92");
    if (crc_of('{8'h81}) !== 8'h71) fail("NOP+ACK CRC not 71");
    data = '{8'h04};
    repeat (16) data.push_back(8'h00);
    if (crc_of(data) !== 8'h2C) fail("STATUS CRC not 2C");
    if (crc_of('{8'h02, 8'h01, 8'h20, 8'h00, 8'h00, 8'h0C}) !== 8'h9D) fail("WRITE_CMD CRC not 9D");
    // Residue 0x42 over a whole good frame; every single-bit and burst error
    // in every byte position is seen.
    for (int len = 2; len <= 12; len++) begin
      frame_bytes = {};
      for (int i = 0; i < len - 1; i++) frame_bytes.push_back(8'($urandom));
      frame_bytes.push_back(crc_of(frame_bytes));
      if (crc_reg(frame_bytes) !== 8'h42) fail($sformatf("residue %02x", crc_reg(frame_bytes)));
      for (int bit_pos = 0; bit_pos < 8 * len; bit_pos++) begin
        for (int burst = 1; burst <= 8 && bit_pos + burst <= 8 * len; burst++) begin
          bytes_t bad;
          bad = frame_bytes;
          for (int b = bit_pos; b < bit_pos + burst; b++) bad[b/8][7-(b%8)] ^= 1'b1;
          if (crc_reg(bad) == 8'h42)
            fail($sformatf("burst of %0d at bit %0d not seen (len %0d)", burst, bit_pos, len));
        end
      end
    end
    $display("crc: check value, worked examples, residue and bursts of 1..8 checked");
  endtask

  // ------------------------------------------------------------------ record sink
  logic [31:0] rec_link_q[$];
  logic [31:0] rec_engine_q[$];
  int ready_pct = 70;
  int not_ready_run = 0;
  always @(posedge clk_sys) begin
    if (m_evt_valid && m_evt_ready && !rst_sys) begin
      n_records++;
      if (m_evt_data[31:28] == 4'h2) rec_link_q.push_back(m_evt_data);
      else if (m_evt_data[31:28] == 4'h1) rec_engine_q.push_back(m_evt_data);
      else fail($sformatf("record of unknown type %08x", m_evt_data));
    end
    // Random back-pressure, but a record taken within 20 cycles (the rate
    // the specification loses none at).
    if (!m_evt_ready) not_ready_run++;
    else not_ready_run = 0;
    m_evt_ready <= (not_ready_run >= 10) || ($urandom_range(0, 99) < ready_pct);
  end
  // Held while valid and not ready.
  logic prev_evt_stall = 1'b0;
  logic [31:0] prev_evt_data = '0;
  always @(posedge clk_sys) begin
    if (prev_evt_stall && !rst_sys && (!m_evt_valid || m_evt_data !== prev_evt_data))
      fail("record not held while not ready");
    prev_evt_stall <= m_evt_valid && !m_evt_ready && !rst_sys;
    prev_evt_data  <= m_evt_data;
  end

  // ------------------------------------------------------------------ MISO timing monitor
  time t_cs_fall = 0;
  time t_sclk_fall = 0;
  bit  rise_in_frame = 1'b0;
  bit  fall_after_rise = 1'b0;
  bit  timing_on = 1'b1;
  always @(negedge cs_n) begin
    t_cs_fall = $time;
    rise_in_frame = 1'b0;
    fall_after_rise = 1'b0;
  end
  always @(posedge sclk) if (!cs_n) rise_in_frame = 1'b1;
  always @(negedge sclk) begin
    if (!cs_n && rise_in_frame) begin
      t_sclk_fall = $time;
      fall_after_rise = 1'b1;
    end
  end
  always @(miso) begin
    if (!cs_n && timing_on && !rst_sys) begin
      time since_cs;
      time since_fall;
      since_cs   = $time - t_cs_fall;
      since_fall = $time - t_sclk_fall;
      n_miso_edges++;
      if (!(since_cs >= 2 * CYC && since_cs <= 4 * CYC) &&
          !(fall_after_rise && since_fall >= 2 * CYC && since_fall <= 4 * CYC))
        fail($sformatf(
             "MISO changed %0d time units (10 a cycle) after the SCLK fall, %0d after cs_n low",
             since_fall,
             since_cs
             ));
    end
  end
  always @(miso_oe) begin
    if (miso_oe && cs_n) fail("miso_oe rose with cs_n high");
    if (miso_oe && timing_on && !rst_sys) begin
      if ($time - t_cs_fall < 2 * CYC || $time - t_cs_fall > 4 * CYC)
        fail($sformatf("miso_oe rose %0d time units (10 a cycle) after cs_n low", $time - t_cs_fall
             ));
    end
  end
  always @(posedge clk_sys) if (miso_oe && cs_n) fail("miso_oe high with cs_n high");
  always @(posedge cs_n) begin
    #1;
    if (miso_oe) fail("miso_oe still high after cs_n rose");
  end

  // ------------------------------------------------------------------ TAP pin tracker
  // The TAP state from tck/tms as the target sees them (IEEE 1149.1 diagram),
  // TCK stops counted in a SHIFT (a gap of more than 2H between two rises).
  logic [3:0] pin_state = TAP_TLR;
  int exp_half = 16;
  longint last_rise_cyc = 0;
  logic [3:0] state_before_rise = TAP_TLR;
  bit measure_on = 1'b0;
  int shift_stops = 0;
  longint shift_bits = 0;
  longint tck_high_start = 0;
  function automatic logic [3:0] tap_next(input logic [3:0] state, input logic tms_bit);
    case (state)
      4'hF: return tms_bit ? 4'hF : 4'hC;
      4'hC: return tms_bit ? 4'h7 : 4'hC;
      4'h7: return tms_bit ? 4'h4 : 4'h6;
      4'h6: return tms_bit ? 4'h1 : 4'h2;
      4'h2: return tms_bit ? 4'h1 : 4'h2;
      4'h1: return tms_bit ? 4'h5 : 4'h3;
      4'h3: return tms_bit ? 4'h0 : 4'h3;
      4'h0: return tms_bit ? 4'h5 : 4'h2;
      4'h5: return tms_bit ? 4'h7 : 4'hC;
      4'h4: return tms_bit ? 4'hF : 4'hE;
      4'hE: return tms_bit ? 4'h9 : 4'hA;
      4'hA: return tms_bit ? 4'h9 : 4'hA;
      4'h9: return tms_bit ? 4'hD : 4'hB;
      4'hB: return tms_bit ? 4'h8 : 4'hB;
      4'h8: return tms_bit ? 4'hD : 4'hA;
      default: return tms_bit ? 4'h7 : 4'hC;
    endcase
  endfunction
  logic tck_prev = 1'b0;
  always @(posedge clk_sys) begin
    if (!trst_n) pin_state <= TAP_TLR;
    else if (tck && !tck_prev) begin
      if (measure_on && state_before_rise == TAP_SHIFT_DR && pin_state == TAP_SHIFT_DR) begin
        shift_bits++;
        if (posedges - last_rise_cyc > 2 * exp_half) shift_stops++;
      end
      state_before_rise <= pin_state;
      pin_state <= tap_next(pin_state, tms);
      last_rise_cyc <= posedges;
      tck_high_start <= posedges;
    end
    if (!tck && tck_prev && !rst_sys && trst_n && posedges - tck_high_start != exp_half)
      fail($sformatf("TCK high %0d cycles, TCK_HALF gives %0d", posedges - tck_high_start, exp_half
           ));
    tck_prev <= tck;
  end

  // ------------------------------------------------------------------ SPI host
  bit spi_mode3 = 1'b0;
  int phase_lo = 80;  // SCLK low, in time units (CYC a cycle)
  int phase_hi = 80;  // SCLK high
  int phase_jitter = 0;  // added at random to each phase
  int miso_flip_bit = -1;  // host's view of this MISO bit of the frame is inverted (a line fault)
  int mosi_flip_bit = -1;  // this MOSI bit of the frame is inverted on the wire
  int frame_bit = 0;

  task automatic set_ratio(input int lo_units, input int hi_units, input int jitter_units);
    phase_lo = lo_units;
    phase_hi = hi_units;
    phase_jitter = jitter_units;
  endtask

  task automatic spi_open();
    if (sclk != spi_mode3) begin
      sclk = spi_mode3;
      #(4 * CYC);
    end
    #($urandom_range(0, CYC - 1));
    cs_n = 1'b0;
    frame_bit = 0;
    #(8 * CYC + 5 + $urandom_range(0, 30));
  endtask

  // One bit: (fall), low phase with MOSI changed inside it, rise (MISO sampled),
  // high phase. wire_tx is the MOSI bit as driven, rx_true MISO on the pin,
  // rx_seen MISO as the host sees it (after a line fault, if any).
  task automatic spi_bit(input logic tx, output logic wire_tx, output logic rx_true,
                         output logic rx_seen);
    int lo;
    int hi;
    int setup_at;
    lo = phase_lo + $urandom_range(0, phase_jitter);
    hi = phase_hi + $urandom_range(0, phase_jitter);
    if (sclk) sclk = 1'b0;
    setup_at = $urandom_range(0, lo - 2 * CYC - 5);
    #(setup_at);
    wire_tx = tx ^ (frame_bit == mosi_flip_bit);
    mosi = wire_tx;
    #(lo - setup_at);
    if (!miso_oe && timing_on) fail("miso_oe low at a rise in the frame");
    rx_true = miso;
    rx_seen = miso ^ (frame_bit == miso_flip_bit);
    sclk = 1'b1;
    frame_bit++;
    #(hi);
  endtask

  task automatic spi_close();
    if (!spi_mode3 && sclk) begin
      sclk = 1'b0;
    end
    #(8 * CYC + 5 + $urandom_range(0, 30));
    cs_n = 1'b1;
    #(8 * CYC + 5 + $urandom_range(0, 60));
  endtask

  // ------------------------------------------------------------------ block model
  // State from the specification; CMD and TDO levels are exact only while
  // the engine is known to be idle (cmd_exact, tdo_exact).
  logic [1:0] m_good_seq;
  logic m_read_seq;
  logic [15:0] m_good_frames;
  logic [7:0] m_flags;
  logic [7:0] m_count[8];
  logic [15:0] m_half;
  logic [15:0] m_sdly;
  logic [2:0] m_irq_mask;
  logic [15:0] m_timeout;
  int m_p;
  bit m_last_ok;
  words_t m_tdo_q;  // every TDO word in the FIFO or still to come, in order
  int m_cmd_level;  // committed words, when cmd_exact
  bit cmd_exact;
  bit tdo_exact;
  bit engine_err;
  logic [3:0] m_tap;  // engine tracker, when the engine is idle
  int exp_link_rec[$];  // expected link records: {code, opcode byte, bits}
  logic [31:0] exp_link_data[$];
  int exp_engine_recs = 0;
  bit last_lost_pending = 1'b0;

  task automatic model_reset();
    m_good_seq = 0;
    m_read_seq = 0;
    m_good_frames = 0;
    m_flags = 0;
    foreach (m_count[i]) m_count[i] = 0;
    m_half = 16;
    m_sdly = 4;
    m_irq_mask = 0;
    m_timeout = 1024;
    m_p = 0;
    m_last_ok = 0;
    m_tdo_q = {};
    m_cmd_level = 0;
    cmd_exact = 1;
    tdo_exact = 1;
    engine_err = 0;
    m_tap = TAP_TLR;
    idle_exact = 1'b1;
    pending_engine_errs = 0;
  endtask

  function automatic logic [1:0] free_code(input int free_words);
    if (free_words < 8) return 2'd0;
    if (free_words < 16) return 2'd1;
    if (free_words < 32) return 2'd2;
    return 2'd3;
  endfunction
  function automatic logic [1:0] avail_code(input int words);
    if (words == 0) return 2'd0;
    if (words < 8) return 2'd1;
    if (words < 16) return 2'd2;
    return 2'd3;
  endfunction
  function automatic int free_bound(input logic [1:0] code);
    case (code)
      2'd0: return 0;
      2'd1: return 8;
      2'd2: return 16;
      default: return 32;
    endcase
  endfunction
  function automatic int avail_bound(input logic [1:0] code);
    case (code)
      2'd0: return 0;
      2'd1: return 1;
      2'd2: return 8;
      default: return 16;
    endcase
  endfunction

  // Words in the TDO FIFO: the expected words, at most a full FIFO (the
  // engine stops TCK for room).
  function automatic int tdo_level();
    return (m_tdo_q.size() > FIFO_DEPTH) ? FIFO_DEPTH : m_tdo_q.size();
  endfunction

  function automatic int ackable_p();
    return (m_last_ok && m_p > 0) ? m_p : 0;
  endfunction

  // Status byte with a mask of the bits the model knows.
  task automatic model_status(output logic [7:0] value, output logic [7:0] mask);
    value = {
      m_good_seq,
      m_read_seq,
      |m_flags,
      free_code(FIFO_DEPTH - m_cmd_level),
      avail_code(tdo_level() - ackable_p())
    };
    mask = {4'hF, cmd_exact ? 2'b11 : 2'b00, tdo_exact ? 2'b11 : 2'b00};
  endtask

  function automatic int op_length(input logic [6:0] op, input int n);
    case (op)
      OP_NOP: return 2;
      OP_WRITE_CMD, OP_READ_TDO: return 3 + 4 * n;
      OP_STATUS: return 18;
      OP_WRITE_REG, OP_READ_REG: return 7;
      default: return -1;
    endcase
  endfunction

  function automatic bytes_t zeros(input int count);
    bytes_t out;
    out = {};
    repeat (count) out.push_back(8'h00);
    return out;
  endfunction

  function automatic bit known_op(input logic [6:0] op);
    return op >= OP_NOP && op <= OP_READ_REG;
  endfunction

  function automatic bit reg_readable(input logic [7:0] addr);
    return addr <= 8'h03;
  endfunction

  function automatic logic [31:0] reg_value(input logic [7:0] addr);
    case (addr)
      8'h00:   return {16'h0, m_half};
      8'h01:   return {16'h0, m_sdly};
      8'h02:   return {29'h0, m_irq_mask};
      8'h03:   return {16'h0, m_timeout};
      default: return 32'h0;
    endcase
  endfunction

  // ------------------------------------------------------------------ frames
  // One frame: the host sends op_byte and the payload words or bytes it is
  // given, its CRC (bad_crc inverts one bit of it), stopping after cut_bits
  // bits when cut_bits >= 0 (0: no SCLK edge at all), or one extra byte.
  // Every MISO byte is compared with the model; the end is judged by the
  // model and the model updated. auto_n >= 0: a WRITE_CMD or READ_TDO whose
  // n is chosen from this frame's status byte (at most auto_n).
  bytes_t host_rx;  // MISO bytes as the host saw them
  bit host_crc_ok;  // the host's check of the block's CRC
  logic [7:0] host_status;
  int frame_err;  // the model's judgement of the last frame
  int frame_n;  // n of the last WRITE_CMD or READ_TDO
  words_t host_cmd_q;  // words an auto_n WRITE_CMD takes from
  words_t frame_words;  // words read by the last READ_TDO, as seen by the host
  logic [7:0] status_block[18];
  int hold_open_units = 0;
  bit expect_timeout = 1'b0;
  bit idle_exact = 1'b1;  // the engine is known idle
  int pending_engine_errs = 0;  // bad command words taken, not yet seen idle  // extra time with cs_n low after the last bit (time-out)
  bit rst_in_frame = 1'b0;  // rst_sys pulse after rst_at_bit bits
  int rst_at_bit = -1;

  // Callers post a request to the one process that runs frames, so that the
  // frame code exists once in the simulation.
  logic [7:0] rq_op;
  bytes_t rq_payload;
  int rq_cut;
  bit rq_bad_crc;
  bit rq_extra;
  int rq_auto;
  bit rq_valid = 1'b0;
  bit rq_done = 1'b0;
  task automatic frame(input logic [7:0] op_byte, input bytes_t payload, input int cut_bits = -1,
                       input bit bad_crc = 1'b0, input bit extra_byte = 1'b0,
                       input int auto_n = -1);
    rq_op = op_byte;
    rq_payload = payload;
    rq_cut = cut_bits;
    rq_bad_crc = bad_crc;
    rq_extra = extra_byte;
    rq_auto = auto_n;
    rq_done = 1'b0;
    rq_valid = 1'b1;
    wait (rq_done);
  endtask
  initial begin
    forever begin
      wait (rq_valid);
      rq_valid = 1'b0;
      frame_body(rq_op, rq_payload, rq_cut, rq_bad_crc, rq_extra, rq_auto);
      rq_done = 1'b1;
    end
  end

  task automatic frame_body(input logic [7:0] op_byte, input bytes_t payload, input int cut_bits,
                            input bit bad_crc, input bit extra_byte, input int auto_n);
    bytes_t tx;
    bytes_t wire_bytes;
    bytes_t rx_true;
    logic [7:0] st_value;
    logic [7:0] st_mask;
    logic [7:0] expect_byte[$];
    logic [7:0] expect_mask[$];
    int total_bits;
    int sent_bits;
    int length;
    int n;
    bit ack;
    int free_at0;
    int avail_at0;
    int base;
    int code;
    logic [7:0] rx_crc_reg;
    bit dead;  // unknown opcode or time-out: 0x00 to the end, no CRC
    time t_open;
    logic [6:0] op;
    words_t read_words;
    bit reset_hit;
    op = op_byte[6:0];
    n_frames++;
    reset_hit = 1'b0;
    model_status(st_value, st_mask);
    tx = {op_byte};
    foreach (payload[i]) tx.push_back(payload[i]);
    host_rx = {};
    rx_true = {};
    wire_bytes = {};
    frame_words = {};
    spi_open();
    t_open = $time;
    // Bytes are built as the frame runs: n of an auto frame is chosen after
    // the status byte, and the CRC after the last payload byte.
    n = (tx.size() > 1) ? int'(tx[1]) : 0;
    length = op_length(op, n);
    ack = 1'b0;
    free_at0 = FIFO_DEPTH - m_cmd_level;
    avail_at0 = 0;
    base = 0;
    dead = !known_op(op);
    sent_bits = 0;
    total_bits = -1;
    begin
      int byte_index;
      byte_index = 0;
      forever begin
        logic [7:0] tx_byte;
        logic [7:0] wire_byte;
        logic [7:0] rx_byte_true;
        logic [7:0] rx_byte_seen;
        logic [7:0] exp_value;
        logic [7:0] exp_mask;
        bit is_crc_byte;
        // Which byte goes next.
        if (auto_n >= 0 && byte_index == 1) begin
          if (op_byte[6:0] == OP_WRITE_CMD) begin
            n = free_bound(host_rx[0][3:2]);
            if (n > auto_n) n = auto_n;
            if (n > host_cmd_q.size()) n = host_cmd_q.size();
            tx = {op_byte, 8'(n)};
            for (int i = 0; i < n; i++)
            for (int b = 3; b >= 0; b--) tx.push_back(host_cmd_q[i][8*b+:8]);
          end else begin
            n = avail_bound(host_rx[0][1:0]);
            if (n > auto_n) n = auto_n;
            tx = {op_byte, 8'(n)};
            repeat (4 * n) tx.push_back(8'h00);
          end
        end
        is_crc_byte = 1'b0;
        if (byte_index < tx.size()) tx_byte = tx[byte_index];
        else if (byte_index == tx.size()) begin
          tx_byte = crc_of(tx) ^ (bad_crc ? 8'(1 << $urandom_range(0, 7)) : 8'h00);
          is_crc_byte = 1'b1;
        end else if (byte_index == tx.size() + 1 && extra_byte) tx_byte = 8'h00;
        else break;
        // Expected MISO byte.
        exp_mask = 8'hFF;
        if (byte_index == 0) begin
          exp_value = st_value;
          exp_mask  = st_mask;
        end else if (expect_timeout) begin
          exp_value = 8'h00;
          exp_mask  = 8'h00;  // the time-out falls somewhere in the frame
        end else if (dead) begin
          exp_value = 8'h00;
        end else if (byte_index == length - 1 && length > 0) begin
          exp_value = crc_of(rx_true);
        end else if (byte_index >= length && length > 0) begin
          exp_value = 8'h00;
          exp_mask  = 8'h00;  // beyond the frame: not specified
        end else begin
          case (op)
            OP_WRITE_CMD: begin
              if (byte_index == 1) begin
                exp_value = 8'(free_at0);
                if (!cmd_exact) exp_mask = 8'h00;
              end else exp_value = 8'h00;
            end
            OP_READ_TDO: begin
              if (byte_index == 1) begin
                exp_value = 8'(avail_at0);
                if (!tdo_exact) exp_mask = 8'h00;
              end else begin
                int word_i;
                word_i = (byte_index - 2) / 4;
                if (n <= avail_at0 && base + word_i < m_tdo_q.size())
                  exp_value = m_tdo_q[base+word_i][8*(3-(byte_index-2)%4)+:8];
                else exp_value = 8'h00;
              end
            end
            OP_STATUS: begin
              exp_value = 8'h00;
              exp_mask  = 8'h00;  // checked against the model after the frame
            end
            OP_READ_REG: begin
              if (byte_index == 1) exp_value = 8'h00;
              else if (reg_readable(wire_bytes[1])) begin
                logic [31:0] value;
                value = reg_value(wire_bytes[1]);
                exp_value = value[8*(5-byte_index)+:8];
              end else exp_value = 8'h00;
            end
            default: exp_value = 8'h00;
          endcase
        end
        // Send it.
        for (int b = 7; b >= 0; b--) begin
          logic wire_bit;
          logic rx_t;
          logic rx_s;
          if (cut_bits >= 0 && sent_bits >= cut_bits) break;
          spi_bit(tx_byte[b], wire_bit, rx_t, rx_s);
          if (rst_in_frame && sent_bits + 1 == rst_at_bit) begin
            do_reset_pulse();
            reset_hit = 1'b1;
          end
          wire_byte[b] = wire_bit;
          rx_byte_true[b] = rx_t;
          rx_byte_seen[b] = rx_s;
          sent_bits++;
        end
        if (cut_bits >= 0 && sent_bits >= cut_bits && sent_bits % 8 != 0) break;
        if (cut_bits >= 0 && sent_bits < 8 * (byte_index + 1)) break;
        wire_bytes.push_back(wire_byte);
        rx_true.push_back(rx_byte_true);
        host_rx.push_back(rx_byte_seen);
        if (!reset_hit && !(rst_in_frame && rst_at_bit >= 0 && sent_bits >= rst_at_bit)) begin
          if (((rx_byte_true ^ exp_value) & exp_mask) != 0)
            fail($sformatf(
                 "frame %0d op %02x byte %0d: MISO %02x, expected %02x mask %02x",
                 n_frames,
                 op_byte,
                 byte_index,
                 rx_byte_true,
                 exp_value,
                 exp_mask
                 ));
          n_bytes_checked++;
        end
        // End of byte 0: acknowledgement, F and A fixed.
        if (byte_index == 0) begin
          ack  = wire_byte[7] && m_last_ok && m_p > 0;
          base = ack ? m_p : 0;
          if (cmd_exact) free_at0 = FIFO_DEPTH - m_cmd_level;
          avail_at0 = tdo_level() - base;
        end
        if (byte_index == 0) begin
          op   = wire_byte[6:0];
          dead = !known_op(op);
          if (op != OP_WRITE_CMD && op != OP_READ_TDO) length = op_length(op, 0);
        end
        if (byte_index == 1 && (op == OP_WRITE_CMD || op == OP_READ_TDO)) begin
          n = int'(wire_byte);
          length = op_length(op, n);
        end
        if (byte_index == 1 && op == OP_WRITE_CMD && !cmd_exact) free_at0 = int'(rx_byte_true);
        if (byte_index == 1 && op == OP_READ_TDO) begin
          if (!tdo_exact) begin
            if (int'(rx_byte_true) > m_tdo_q.size() - base)
              fail($sformatf(
                   "A = %0d above the words to come %0d", rx_byte_true, m_tdo_q.size() - base));
            avail_at0 = int'(rx_byte_true);
          end
        end
        byte_index++;
      end
    end
    if (hold_open_units > 0) #(hold_open_units);
    spi_close();
    timing_on = 1'b1;
    if (reset_hit) begin
      frame_err = -1;
      return;
    end
    // Host's check of the block's answer.
    host_crc_ok = 1'b0;
    if (length > 0 && host_rx.size() == length && !dead) host_crc_ok = crc_reg(host_rx) == 8'h42;
    host_status = host_rx.size() > 0 ? host_rx[0] : 8'h00;
    if (op == OP_READ_TDO)
      for (int i = 0; i < n && 2 + 4 * i + 3 < host_rx.size(); i++)
        frame_words.push_back({host_rx[2+4*i], host_rx[3+4*i], host_rx[4+4*i], host_rx[5+4*i]});
    if (op == OP_STATUS)
      for (int i = 0; i < 18 && i < rx_true.size(); i++) status_block[i] = rx_true[i];
    // Judgement, in the specification's order.
    if (sent_bits == 0) code = E_EMPTY;
    else if (expect_timeout) code = E_TIMEOUT;
    else if (sent_bits >= 8 && !known_op(wire_bytes[0][6:0])) code = E_BAD_OP;
    else begin
      logic [6:0] wop;
      int wn;
      int wlen;
      wop  = (sent_bits >= 8) ? wire_bytes[0][6:0] : 7'h0;
      wn   = (sent_bits >= 16) ? int'(wire_bytes[1]) : 0;
      wlen = op_length(wop, wn);
      if (sent_bits < 8 || ((wop == OP_WRITE_CMD || wop == OP_READ_TDO) && sent_bits < 16) ||
          sent_bits != 8 * wlen)
        code = E_LENGTH;
      else if (crc_reg(wire_bytes) != 8'h42) code = E_CRC;
      else if ((wop == OP_WRITE_REG && wire_bytes[1] > 8'h04) ||
               (wop == OP_READ_REG && !reg_readable(
              wire_bytes[1]
          )))
        code = E_BAD_OP;
      else if (wop == OP_WRITE_CMD && wn > free_at0) code = E_CMD_FULL;
      else if (wop == OP_READ_TDO && wn > avail_at0) code = E_TDO_SHORT;
      else code = E_NONE;
    end
    frame_err = code;
    frame_n   = n;
    if (code == E_NONE) begin
      if (op == OP_STATUS) check_status_block();
      if (ack) begin
        repeat (m_p) void'(m_tdo_q.pop_front());
        m_read_seq = ~m_read_seq;
      end
      m_p = (op == OP_READ_TDO) ? n : 0;
      m_last_ok = 1'b1;
      m_good_seq++;
      m_good_frames++;
      if (op == OP_WRITE_CMD && n > 0) begin
        cmd_exact  = 1'b0;
        idle_exact = 1'b0;
        if (auto_n >= 0) repeat (n) void'(host_cmd_q.pop_front());
      end
      if (op == OP_WRITE_REG) begin
        logic [31:0] value;
        value = {wire_bytes[2], wire_bytes[3], wire_bytes[4], wire_bytes[5]};
        case (wire_bytes[1])
          8'h00: m_half = value[15:0];
          8'h01: m_sdly = value[15:0];
          8'h02: m_irq_mask = value[2:0];
          8'h03: m_timeout = value[15:0];
          default: begin
            for (int i = 0; i < 8; i++)
            if (value[i]) begin
              m_flags[i] = 1'b0;
              m_count[i] = 0;
            end
            if (value[7]) engine_err = 1'b0;
          end
        endcase
      end
    end else begin
      logic [31:0] rec;
      model_frame_error(code);
      rec = {
        4'h2,
        1'b0,
        7'(code),
        (sent_bits >= 8) ? wire_bytes[0] : 8'h00,
        12'(sent_bits > 4095 ? 4095 : sent_bits)
      };
      exp_link_data.push_back(rec);
    end
  endtask

  // STATUS block against the model (levels only where the model knows them).
  task automatic check_status_block();
    logic [7:0] causes;
    if (cmd_exact && status_block[1] != 8'(m_cmd_level))
      fail($sformatf("CMD_LEVEL %0d, model %0d", status_block[1], m_cmd_level));
    if (tdo_exact && status_block[2] != 8'(tdo_level()))
      fail($sformatf("TDO_LEVEL %0d, model %0d", status_block[2], tdo_level()));
    if (status_block[3] != {ackable_p() > 0, 1'b0, 6'(m_p)})
      fail($sformatf("PENDING %02x, model P %0d last_ok %0d", status_block[3], m_p, m_last_ok));
    if (idle_exact) begin
      if (status_block[4] != {m_tap, 1'b1, 1'b0, engine_err, 1'b0})
        fail($sformatf("ENGINE %02x, model tap %x err %0d", status_block[4], m_tap, engine_err));
    end
    if ((status_block[5] ^ m_flags) & (idle_exact ? 8'hFF : 8'h7F))
      fail($sformatf("ERR_FLAGS %02x, model %02x", status_block[5], m_flags));
    for (int i = 0; i < 8; i++)
      if (status_block[6+i] != m_count[i] && (idle_exact || i != 7))
        fail($sformatf("ERR_COUNT[%0d] %0d, model %0d", i, status_block[6+i], m_count[i]));
    if ({status_block[14], status_block[15]} != m_good_frames)
      fail($sformatf(
           "GOOD_FRAMES %0d, model %0d", {status_block[14], status_block[15]}, m_good_frames));
    if (idle_exact && cmd_exact && tdo_exact) begin
      causes = {5'b0, |m_flags, m_cmd_level == 0, tdo_level() > 0};
      if (status_block[16] != {4'b0, |(causes[2:0] & m_irq_mask), causes[2:0]})
        fail($sformatf(
             "IRQ byte %02x, model causes %03b mask %03b", status_block[16], causes[2:0], m_irq_mask
             ));
    end
  endtask

  // ------------------------------------------------------------------ frame helpers
  task automatic nop(input bit ack_bit = 1'b0);
    frame({ack_bit, OP_NOP}, no_bytes);
  endtask
  task automatic status(input bit ack_bit = 1'b0);
    frame({ack_bit, OP_STATUS}, zeros(16));
  endtask
  task automatic write_reg(input logic [7:0] addr, input logic [31:0] value);
    frame({1'b0, OP_WRITE_REG}, '{addr, value[31:24], value[23:16], value[15:8], value[7:0]});
    if (frame_err != E_NONE) fail($sformatf("WRITE_REG %02x not taken: %0d", addr, frame_err));
  endtask
  task automatic read_reg(input logic [7:0] addr);
    frame({1'b0, OP_READ_REG}, '{addr, 8'h00, 8'h00, 8'h00, 8'h00});
  endtask
  function automatic bytes_t words_bytes(input words_t words);
    bytes_t out;
    out = {8'(words.size())};
    foreach (words[i]) for (int b = 3; b >= 0; b--) out.push_back(words[i][8*b+:8]);
    return out;
  endfunction
  // Write command words; expected TDO words join the model's queue.
  task automatic write_cmd(input words_t words, input words_t tdo_expect, input bit ack_bit = 0);
    frame({ack_bit, OP_WRITE_CMD}, words_bytes(words));
    if (frame_err != E_NONE) fail($sformatf("WRITE_CMD not taken: %0d", frame_err));
    else begin
      foreach (tdo_expect[i]) m_tdo_q.push_back(tdo_expect[i]);
      if (words.size() > 0) begin
        cmd_exact  = 1'b0;
        tdo_exact  = 1'b0;
        idle_exact = 1'b0;
      end
    end
  endtask
  task automatic read_tdo(input int n, input bit ack_bit);
    bytes_t payload;
    payload = {8'(n)};
    repeat (4 * n) payload.push_back(8'h00);
    frame({ack_bit, OP_READ_TDO}, payload);
  endtask

  // Poll STATUS until the engine is idle with no committed word, twice.
  task automatic wait_idle();
    int seen;
    seen = 0;
    for (int tries = 0; tries < 400 && seen < 2; tries++) begin
      frame({1'b0, OP_STATUS}, zeros(16));
      if (frame_err == E_NONE && status_block[1] == 0 && status_block[4][3]) seen++;
      else seen = 0;
      if (seen == 0) #($urandom_range(100, 3000));
    end
    if (seen < 2) fail("engine never idle");
    cmd_exact = 1'b1;
    m_cmd_level = 0;
    tdo_exact = 1'b1;
    m_tap = pin_state;
    if (status_block[4][7:4] != pin_state)
      fail($sformatf("engine tracker %x, TAP pins %x", status_block[4][7:4], pin_state));
    if (status_block[2] != 8'(m_tdo_q.size()))
      fail($sformatf("TDO_LEVEL %0d after the commands, model %0d", status_block[2], m_tdo_q.size()
           ));
    idle_exact = 1'b1;
    if (pending_engine_errs > 0) begin
      engine_err = 1'b1;
      m_flags[7] = 1'b1;
      m_count[7] = (m_count[7] + pending_engine_errs > 255) ? 8'd255 : m_count[7] + 8'(pending_engine_errs);
      pending_engine_errs = 0;
    end
  endtask

  // Read count TDO words, n chosen from each frame's status byte, each read
  // acknowledged by the next frame.
  task automatic read_all(input int count, output words_t kept);
    int tries;
    kept  = {};
    tries = 0;
    while (kept.size() < count && tries < 2000) begin
      int want;
      tries++;
      want = count - kept.size();
      if (want > 8) want = 8;
      frame({1'b0, OP_READ_TDO}, no_bytes, -1, 1'b0, 1'b0, want);
      if (frame_err != E_NONE) begin
        fail($sformatf("READ_TDO of %0d not taken: %0d", frame_n, frame_err));
        return;
      end
      if (!host_crc_ok) fail("READ_TDO answer fails its CRC");
      foreach (frame_words[i]) kept.push_back(frame_words[i]);
      nop(1'b1);  // acknowledge
      if (frame_n == 0) #($urandom_range(100, 3000));
    end
  endtask

  // ------------------------------------------------------------------ TAP programs
  function automatic logic [31:0] c_move(input logic [3:0] target);
    return {4'h2, 24'h0, target};
  endfunction
  function automatic logic [31:0] c_shift(input int n, input bit capture, input bit exit_bit);
    return {4'h3, 10'h0, capture, exit_bit, 16'(n)};
  endfunction
  function automatic logic [31:0] c_runtest(input int n);
    return {4'h4, 12'h0, 16'(n)};
  endfunction
  function automatic logic [31:0] c_wait(input int n);
    return {4'h6, 12'h0, 16'(n)};
  endfunction

  // Load an instruction (exit to Run-Test/Idle through Update-IR); capture
  // returns the IR capture word.
  task automatic prog_ir(inout words_t words, inout words_t tdo, input logic [4:0] instr,
                         input bit capture);
    words.push_back(c_move(TAP_SHIFT_IR));
    words.push_back(c_shift(5, capture, 1'b1));
    words.push_back({27'h0, instr});
    words.push_back(c_move(TAP_RTI));
    if (capture) tdo.push_back({27'h0, 2'b00, guard_tripped, 2'b01});
  endtask

  // IDCODE: reset to Test-Logic-Reset (IDCODE selected), read 32 bits; the
  // IR capture and a BYPASS bit read too.
  task automatic run_idcode();
    words_t words;
    words_t tdo;
    words_t kept;
    words = '{
        c_move(TAP_TLR),
        c_move(TAP_SHIFT_DR),
        c_shift(32, 1, 1),
        32'hFFFF_FFFF,
        c_move(TAP_RTI)
    };
    tdo = '{SCAN_IDCODE};
    prog_ir(words, tdo, IR_IDCODE, 1'b1);
    words.push_back(c_move(TAP_SHIFT_DR));
    words.push_back(c_shift(32, 1, 1));
    words.push_back($urandom);
    words.push_back(c_move(TAP_RTI));
    tdo.push_back(SCAN_IDCODE);
    write_cmd(words, tdo);
    wait_idle();
    read_all(tdo.size(), kept);
    foreach (tdo[i])
      if (kept.size() <= i || kept[i] !== tdo[i])
        fail($sformatf(
             "IDCODE program word %0d: %08x, expected %08x",
             i,
             kept.size() > i ? kept[i] : 32'hx,
             tdo[i]
             ));
  endtask

  // SAMPLE/PRELOAD: capture of random core and pad values, shifted out while
  // a preload pattern goes in; EXTEST then drives the preload on the pads.
  function automatic logic [N_CELLS-1:0] capture_cells();
    logic [N_CELLS-1:0] cells;
    for (int p = 0; p < N_BIDIR; p++) begin
      cells[3*p]   = core_o[p];
      cells[3*p+1] = core_oe[p];
      cells[3*p+2] = pad_i[p];
    end
    for (int j = 0; j < N_IN; j++) cells[3*N_BIDIR+j] = pad_i[N_BIDIR+j];
    return cells;
  endfunction

  task automatic run_sample_extest(input bit do_extest);
    words_t words;
    words_t tdo;
    words_t kept;
    logic [N_CELLS-1:0] cells;
    logic [63:0] preload;
    core_o  = N_BIDIR'($urandom);
    core_oe = N_BIDIR'($urandom);
    pad_i   = (N_BIDIR + N_IN)'($urandom);
    cells   = capture_cells();
    preload = {$urandom, $urandom};
    words   = {};
    tdo     = {};
    prog_ir(words, tdo, IR_SAMPLE, 1'b0);
    words.push_back(c_move(TAP_SHIFT_DR));
    words.push_back(c_shift(N_CELLS, 1, 1));
    words.push_back(preload[31:0]);
    words.push_back(preload[63:32]);
    words.push_back(c_move(TAP_RTI));  // Update-DR: preload into the latches
    tdo.push_back(cells[31:0]);
    tdo.push_back({12'h0, cells[N_CELLS-1:32]});
    if (do_extest) begin
      prog_ir(words, tdo, IR_EXTEST, 1'b0);
      // Keep TCK running so that the guard does not trip while the pads are looked at.
      words.push_back(c_runtest(2000));
    end
    write_cmd(words, tdo);
    if (do_extest) begin
      logic [N_BIDIR-1:0] exp_o;
      logic [N_BIDIR-1:0] exp_oe;
      for (int p = 0; p < N_BIDIR; p++) begin
        exp_o[p]  = preload[3*p];
        exp_oe[p] = preload[3*p+1];
      end
      // The pads follow the preload from the Update-IR of EXTEST on.
      for (int i = 0; i < 200_000 && !(pad_o === exp_o && pad_oe === exp_oe); i++) tick(1);
      core_o  = ~core_o;
      core_oe = ~core_oe;
      tick(20 * 32);
      if (pad_o !== exp_o || pad_oe !== exp_oe || guard_tripped)
        fail($sformatf("EXTEST pads %04x/%04x, preload %04x/%04x", pad_o, pad_oe, exp_o, exp_oe));
      // TCK stops after the RUNTEST: the guard trips after STALL_CYCLES.
      for (int i = 0; i < 200_000 && !guard_tripped; i++) tick(1);
      if (!guard_tripped) fail("guard did not trip after the RUNTEST");
      if (pad_oe !== '0 || pad_o !== '0) fail("tripped pads not at the safe set");
      wait_idle();
      write_cmd('{c_move(TAP_TLR)}, no_words);
      wait_idle();
      if (guard_tripped) fail("guard still tripped after Test-Logic-Reset");
    end else begin
      tick(10);
      if (pad_o !== core_o || pad_oe !== core_oe) fail("SAMPLE changed the pads");
      wait_idle();
    end
    read_all(tdo.size(), kept);
    foreach (tdo[i])
      if (kept.size() <= i || kept[i] !== tdo[i])
        fail($sformatf(
             "SAMPLE word %0d: %08x, expected %08x", i, kept.size() > i ? kept[i] : 32'hx, tdo[i]));
  endtask

  // ------------------------------------------------------------------ reset
  task automatic do_reset_pulse();
    fork
      begin
        @(negedge clk_sys);
        rst_sys = 1'b1;
        tick(4 + $urandom_range(0, 4));
        @(negedge clk_sys);
        rst_sys = 1'b0;
      end
    join_none
    timing_on = 1'b0;
    check_records();
    model_reset();
    exp_half = 16;
  endtask

  // Records received against the model's, then both forgotten.
  task automatic check_records();
    if (rec_link_q.size() != exp_link_data.size())
      fail($sformatf("%0d link records, model %0d", rec_link_q.size(), exp_link_data.size()));
    foreach (exp_link_data[i]) begin
      if (i >= rec_link_q.size()) break;
      if (exp_link_data[i][26:20] == 7'(E_TIMEOUT)) begin
        if (rec_link_q[i][31:12] !== exp_link_data[i][31:12])
          fail($sformatf("link record %0d: %08x, model %08x", i, rec_link_q[i], exp_link_data[i]));
      end else if (rec_link_q[i] !== exp_link_data[i])
        fail($sformatf("link record %0d: %08x, model %08x", i, rec_link_q[i], exp_link_data[i]));
    end
    if (rec_engine_q.size() != exp_engine_recs)
      fail($sformatf("%0d engine records, expected %0d", rec_engine_q.size(), exp_engine_recs));
    foreach (rec_engine_q[i])
      if (rec_engine_q[i] !== 32'h1010_1234) fail($sformatf("engine record %08x", rec_engine_q[i]));
    rec_link_q = {};
    rec_engine_q = {};
    exp_link_data = {};
    exp_engine_recs = 0;
  endtask

  // ------------------------------------------------------------------ scenarios
  task automatic random_link_setup();
    case ($urandom_range(
        0, 5
    ))
      0: set_ratio(80, 80, 0);  // clk_sys / 16
      1: set_ratio(70, 90, 0);  // / 16, low at the 7-cycle limit
      2: set_ratio(90, 70, 0);  // / 16, high at the limit
      3: set_ratio(80, 90, 0);  // / 17
      4: set_ratio(120, 120, 0);  // / 24
      default: set_ratio(320, 320, 200);  // / 64 and slower, uneven
    endcase
    spi_mode3 = $urandom_range(0, 1);
  endtask

  task automatic check_registers();
    for (int addr = 0; addr <= 3; addr++) begin
      read_reg(8'(addr));
      if (frame_err != E_NONE) fail($sformatf("READ_REG %0d not taken", addr));
    end
  endtask

  // Every operation, both modes, every ratio; registers written and read back.
  task automatic run_link();
    for (int round = 0; round < 120; round++) begin
      random_link_setup();
      case ($urandom_range(
          0, 5
      ))
        0: nop($urandom_range(0, 1));
        1: status($urandom_range(0, 1));
        2: write_reg(8'h02, $urandom);
        3:
        write_reg(8'h03, {$urandom_range(0, 1) ? 16'hFFFF : 16'h0, 16'($urandom_range(64, 65535))});
        4: read_reg(8'($urandom_range(0, 3)));
        default: read_tdo(0, 1'b0);
      endcase
      if (frame_err != E_NONE) fail($sformatf("link round %0d: frame error %0d", round, frame_err));
      #($urandom_range(0, 2000));
    end
    // TCK_HALF and TDO_SAMPLE_DLY take effect: the TCK high phase is measured.
    write_reg(8'h00, 32'h0001_0014);
    write_reg(8'h01, 32'h0000_0006);
    exp_half = 20;
    write_cmd('{c_move(TAP_RTI), c_runtest(10)}, no_words);
    wait_idle();
    write_reg(8'h00, 32'h0000_0003);  // below 4 acts as 4
    exp_half = 4;
    write_cmd('{c_runtest(10)}, no_words);
    wait_idle();
    write_reg(8'h00, 32'h0000_0010);
    exp_half = 16;
    check_registers();
    status();
  endtask

  task automatic run_scan();
    for (int round = 0; round < 3; round++) begin
      random_link_setup();
      run_idcode();
      random_link_setup();
      run_sample_extest(1'b0);
      random_link_setup();
      run_sample_extest(1'b1);
    end
    status();
  endtask

  // Error frames at random points; each judged, recorded and counted, and
  // nothing else moved (levels, pending read, registers, GOOD_FRAMES).
  task automatic run_errors();
    words_t words;
    words_t tdo;
    words_t first_read;
    int kind;
    // The TDO FIFO filled by a capture SHIFT of 40 words through the IDCODE
    // DR (its 32 bits, then TDI one word later): the engine stops for room,
    // so the command level stays put while the error frames run.
    words = '{c_move(TAP_TLR), c_move(TAP_SHIFT_DR), c_shift(32 * 40, 1, 0)};
    tdo   = '{SCAN_IDCODE};
    for (int i = 0; i < 40; i++) begin
      words.push_back($urandom);
      if (i < 39) tdo.push_back(words[words.size()-1]);
    end
    words.push_back(c_move(TAP_RTI));
    begin
      words_t part;
      part = words[0:27];
      write_cmd(part, tdo);
      tick(30000);
      part = words[28:words.size()-1];
      write_cmd(part, no_words);
    end
    write_reg(8'h02, 32'h0000_0007);
    tick(60000);
    status();
    m_cmd_level = status_block[1];
    cmd_exact   = 1'b1;
    tdo_exact   = 1'b1;
    if (status_block[2] != 8'(FIFO_DEPTH)) fail("TDO FIFO not full for the error rounds");
    for (int round = 0; round < 60; round++) begin
      random_link_setup();
      read_tdo(2, 1'b1);  // pending read of 2
      first_read = frame_words;
      kind = $urandom_range(0, 9);
      case (kind)
        0: frame({1'b1, OP_NOP}, no_bytes, -1, 1'b1);  // bad CRC (lost ACK)
        1: frame({1'b1, OP_STATUS}, zeros(16), $urandom_range(1, 143));  // cut mid-frame
        2: frame({1'b1, 7'($urandom_range(7, 127))}, '{8'h00, 8'h00}, -1);  // unknown opcode
        3:
        // Cut inside the words, on a byte boundary or mid-byte.
        frame(
        {1'b1, OP_WRITE_CMD}, words_bytes('{32'h0, 32'h0}), 16 + $urandom_range(1, 63));
        4:
        frame({1'b1, OP_WRITE_CMD}, words_bytes('{32'h2000_000C}), -1, 1'b0,
              1'b1);  // one byte long
        5: begin
          words_t many;
          many = {};
          repeat (FIFO_DEPTH - m_cmd_level + 1) many.push_back(32'h2000_000C);
          frame({1'b1, OP_WRITE_CMD}, words_bytes(many));  // CMD_FULL
        end
        6:
        read_tdo(tdo_level() - 1 + $urandom_range(0, 2),
                 1'b1);  // TDO_SHORT (acknowledging: fewer waiting)
        7: frame({1'b1, OP_NOP}, no_bytes, 0);  // cs_n low and high, no SCLK edge
        8: frame({1'b1, OP_READ_REG}, '{8'h04, 8'h00, 8'h00, 8'h00, 8'h00});  // bad address
        default: begin
          mosi_flip_bit = $urandom_range(0, 8 * 7 - 1);
          frame({1'b1, OP_WRITE_REG}, '{8'h02, 8'h00, 8'h00, 8'h00, 8'h05});  // a line fault
          mosi_flip_bit = -1;
        end
      endcase
      if (frame_err == E_NONE) fail($sformatf("error kind %0d taken", kind));
      // Nothing moved: the pending read cannot be acknowledged; the same words again.
      status();
      if (status_block[3][7]) fail("pending read acknowledgeable after an error");
      read_tdo(2, 1'b1);
      if (frame_err == E_NONE && frame_words.size() == 2 && first_read.size() == 2 &&
          (frame_words[0] !== first_read[0] || frame_words[1] !== first_read[1]))
        fail("read after an error frame not the same words");
      nop(1'b0);  // drop the pending read
      if (round % 5 == 4) check_registers();
    end
    // Drain: the engine runs on as words are read.
    begin
      words_t kept;
      tdo_exact = 1'b0;
      cmd_exact = 1'b0;
      read_all(m_tdo_q.size(), kept);
      foreach (tdo[i])
      if (i >= kept.size() || kept[i] !== tdo[i]) begin
        fail($sformatf(
             "word %0d after the error rounds: %08x, expected %08x",
             i,
             i < kept.size() ? kept[i] : 32'hx,
             tdo[i]
             ));
        break;
      end
    end
    // A bad command word: an ENGINE record, flag 7, count 7.
    wait_idle();
    write_cmd('{32'h0000_1234, c_move(TAP_RTI)}, no_words);
    exp_engine_recs++;
    pending_engine_errs++;
    wait_idle();
    if (!status_block[5][7] || !status_block[4][1]) fail("engine error not flagged");
    // ERR_CLEAR clears flags and counters.
    write_reg(8'h04, 32'h0000_00FF);
    status();
    // Time-out: FRAME_TIMEOUT 8 (2,048 cycles), a STATUS held open longer.
    set_ratio(80, 80, 0);
    write_reg(8'h03, 32'h0000_0008);
    hold_open_units = 12 * 256 * CYC;
    expect_timeout  = 1'b1;
    frame({1'b0, OP_STATUS}, zeros(16));
    expect_timeout  = 1'b0;
    hold_open_units = 0;
    if (frame_err != E_TIMEOUT) fail("time-out frame taken");
    begin
      int zeros;
      zeros = 0;
      for (int i = host_rx.size() - 1; i > 0 && host_rx[i] == 8'h00; i--) zeros++;
      if (zeros < 1) fail("no 0x00 bytes after the time-out");
    end
    write_reg(8'h03, 32'h0000_0400);
    status();
    // Drain the waiting words.
    begin
      words_t kept;
      wait_idle();
      read_all(m_tdo_q.size(), kept);
    end
    status();
  endtask

  // Acknowledged reads over a long run with line faults both ways: by the
  // host rule no word is lost or kept twice.
  task automatic run_ack();
    words_t sent;
    words_t expect_all;
    words_t kept;
    words_t hist_words[$];
    logic hist_seq[$];
    bit have_read;
    int rounds;
    for (int batch = 0; batch < 4; batch++) begin
      // 24 words through the IDCODE DR in a SHIFT of 25 words: the first is the IDCODE.
      sent = '{c_move(TAP_TLR), c_move(TAP_SHIFT_DR), c_shift(32 * 24, 1, 0)};
      expect_all = '{SCAN_IDCODE};
      for (int i = 0; i < 23; i++) begin
        sent.push_back($urandom);
        expect_all.push_back(sent[sent.size()-1]);
      end
      sent.push_back($urandom);
      sent.push_back(c_move(TAP_RTI));
      write_cmd(sent, expect_all);
      wait_idle();
      kept = {};
      hist_words = {};
      hist_seq = {};
      have_read = 1'b0;
      rounds = 0;
      // Host rule with the status bytes: words of read k kept only when READ_SEQ
      // moved between frame k + 1 and frame k + 2. ACK only after a read whose
      // answer passed the host's CRC check. Faults: one MISO bit inverted on
      // the way to the host, or one MOSI bit on the way to the block (the
      // status byte itself is never hit: the host trusts it).
      while (kept.size() < expect_all.size() && rounds < 600) begin
        bit fault;
        rounds++;
        random_link_setup();
        fault = $urandom_range(0, 3) == 0;
        if (fault) begin
          if ($urandom_range(0, 1)) miso_flip_bit = $urandom_range(8, 8 * 11 - 1);
          else mosi_flip_bit = $urandom_range(0, 8 * 11 - 1);
        end
        if ($urandom_range(0, 4) == 0) frame({have_read, OP_NOP}, no_bytes);
        else frame({have_read, OP_READ_TDO}, no_bytes, -1, 1'b0, 1'b0, $urandom_range(1, 3));
        miso_flip_bit = -1;
        mosi_flip_bit = -1;
        hist_seq.push_back(host_status[5]);
        hist_words.push_back(host_crc_ok ? frame_words : no_words);
        have_read = host_crc_ok && frame_words.size() > 0;
        if (hist_seq.size() >= 3) begin
          int k;
          k = hist_seq.size() - 3;
          if (hist_seq[k+2] != hist_seq[k+1])
            foreach (hist_words[k][i]) kept.push_back(hist_words[k][i]);
          else if (hist_words[k].size() > 0) n_reads_dropped++;
        end
      end
      // Two more frames settle the last read.
      repeat (2) begin
        frame({have_read, OP_NOP}, no_bytes);
        have_read = 1'b0;
        hist_seq.push_back(host_status[5]);
        hist_words.push_back(no_words);
        begin
          int k;
          k = hist_seq.size() - 3;
          if (hist_seq[k+2] != hist_seq[k+1])
            foreach (hist_words[k][i]) kept.push_back(hist_words[k][i]);
          else if (hist_words[k].size() > 0) n_reads_dropped++;
        end
      end
      if (kept.size() != expect_all.size())
        fail($sformatf("host kept %0d words of %0d", kept.size(), expect_all.size()));
      foreach (kept[i])
      if (i < expect_all.size() && kept[i] !== expect_all[i])
        fail($sformatf("kept word %0d: %08x, expected %08x", i, kept[i], expect_all[i]));
      $display("ack: batch %0d, %0d rounds, %0d words kept, %0d good answers dropped so far",
               batch, rounds, kept.size(), n_reads_dropped);
      status();
    end
  endtask

  // rst_sys in mid-frame and in mid-shift.
  task automatic run_reset();
    for (int round = 0; round < 6; round++) begin
      random_link_setup();
      // Mid-frame: the rest of the frame is ignored; all state back to reset.
      rst_in_frame = 1'b1;
      rst_at_bit   = $urandom_range(1, 140);
      frame({1'b0, OP_STATUS}, zeros(16));
      rst_in_frame = 1'b0;
      rst_at_bit   = -1;
      tick(20);
      status();
      check_registers();
      // Mid-shift: a long SHIFT running, then rst_sys; trst_n resets the TAP.
      begin
        words_t words;
        words = '{c_move(TAP_SHIFT_DR), c_shift(4096, 0, 0)};
        repeat (7) words.push_back($urandom);
        write_cmd(words, no_words);
        tick($urandom_range(100, 3000));
        do_reset_pulse();
        tick(20);
        if (pin_state != TAP_TLR) fail("TAP not in Test-Logic-Reset after rst_sys");
        status();
        wait_idle();
        run_idcode();
      end
    end
  endtask

  // A host that stops feeding a SHIFT under EXTEST trips the target's guard.
  task automatic run_stall();
    words_t words;
    words_t tdo;
    words = {};
    tdo   = {};
    prog_ir(words, tdo, IR_EXTEST, 1'b0);
    words.push_back(c_move(TAP_SHIFT_DR));
    words.push_back(c_shift(32 * 6, 0, 1));
    words.push_back(32'h0);
    words.push_back(32'h0);
    write_cmd(words, no_words);  // 2 of 6 data words: TCK stops in the SHIFT
    for (int i = 0; i < 20_000 && !guard_tripped; i++) tick(1);
    if (!guard_tripped) fail("guard not tripped by a stalled host under EXTEST");
    status();
    if (!status_block[4][2]) fail("engine not stalled");
    write_cmd('{32'h0, 32'h0, 32'h0, 32'h0, c_move(TAP_RTI)}, no_words);
    wait_idle();
    if (!guard_tripped) fail("the trip ended without Test-Logic-Reset");
    write_cmd('{c_move(TAP_TLR)}, no_words);
    wait_idle();
    if (guard_tripped) fail("guard tripped after Test-Logic-Reset");
  endtask

  // Throughput: long SHIFTs at SCLK = clk_sys / 16 fed in 8-word frames.
  task automatic run_throughput();
    words_t tdo;
    words_t kept;
    longint t0;
    int n_words;
    // Without capture, TCK = clk_sys / 32.
    set_ratio(80, 80, 0);
    spi_mode3 = 1'b0;
    n_words = 512;
    // A WAIT first, so that the FIFO is filled before the SHIFT starts.
    host_cmd_q = '{
        c_move(TAP_TLR),
        c_move(TAP_SHIFT_DR),
        c_wait(30000),
        c_shift(32 * n_words, 0, 1)
    };
    repeat (n_words) host_cmd_q.push_back($urandom);
    host_cmd_q.push_back(c_move(TAP_RTI));
    shift_stops = 0;
    shift_bits = 0;
    measure_on = 1'b1;
    cmd_exact = 1'b0;
    t0 = posedges;
    while (host_cmd_q.size() > 0) begin
      frame({1'b0, OP_WRITE_CMD}, no_bytes, -1, 1'b0, 1'b0, 8);
      if (frame_err != E_NONE) fail($sformatf("feed frame error %0d", frame_err));
    end
    wait_idle();
    measure_on = 1'b0;
    $display("FIGURE throughput_no_capture tck_stops=%0d target=0 bits=%0d cycles=%0d",
             shift_stops, shift_bits, posedges - t0);
    if (shift_stops != 0) fail("TCK stopped in a long SHIFT without capture");
    if (shift_bits != 32 * n_words - 1) fail($sformatf("%0d shift bits", shift_bits));
    // With capture at TCK_HALF 18 (T = 36, f_SCLK / f_TCK = 2.25): no stop;
    // at TCK_HALF 16 the stops are counted only.
    capture_run(18, 1'b1);
    capture_run(16, 1'b0);
  endtask

  // A long SHIFT with capture under BYPASS at TCK_HALF half: a write and a
  // read of up to 8 words by turns, n from each frame's status byte.
  task automatic capture_run(input int half, input bit must_hold);
    words_t tdo;
    words_t kept;
    longint t0;
    int n_words;
    write_reg(8'h00, 32'(half));
    exp_half = half;
    n_words = 256;
    // BYPASS: TDO is TDI one bit later, the first bit 0.
    host_cmd_q = {};
    prog_ir(host_cmd_q, tdo, IR_BYPASS, 1'b0);
    host_cmd_q.push_back(c_move(TAP_SHIFT_DR));
    host_cmd_q.push_back(c_wait(30000));
    host_cmd_q.push_back(c_shift(32 * n_words, 1, 1));
    begin
      logic carry;
      carry = 1'b0;
      tdo   = {};
      for (int i = 0; i < n_words; i++) begin
        logic [31:0] data;
        data = $urandom;
        host_cmd_q.push_back(data);
        tdo.push_back({data[30:0], carry});
        carry = data[31];
      end
    end
    host_cmd_q.push_back(c_move(TAP_RTI));
    foreach (tdo[i]) m_tdo_q.push_back(tdo[i]);
    tdo_exact = 1'b0;
    shift_stops = 0;
    shift_bits = 0;
    measure_on = 1'b1;
    kept = {};
    t0 = posedges;
    begin
      bit pending;
      pending = 1'b0;
      while (host_cmd_q.size() > 0 || kept.size() < n_words) begin
        if (host_cmd_q.size() > 0) begin
          frame({pending, OP_WRITE_CMD}, no_bytes, -1, 1'b0, 1'b0, 8);
          if (frame_err != E_NONE) fail($sformatf("feed frame error %0d", frame_err));
          pending = 1'b0;
        end
        frame({pending, OP_READ_TDO}, no_bytes, -1, 1'b0, 1'b0, 8);
        if (frame_err != E_NONE) fail($sformatf("read frame error %0d", frame_err));
        foreach (frame_words[i]) kept.push_back(frame_words[i]);
        pending = frame_n > 0;
        if (host_cmd_q.size() == 0 && pending) begin
          nop(1'b1);
          pending = 1'b0;
        end
        if (posedges - t0 > 3_000_000) break;
      end
    end
    measure_on = 1'b0;
    if (must_hold) begin
      $display("FIGURE throughput_capture_ratio_2.25 tck_stops=%0d target=0 bits=%0d cycles=%0d",
               shift_stops, shift_bits, posedges - t0);
      if (shift_stops != 0) fail("TCK stopped in a long SHIFT with capture at TCK_HALF 18");
    end else begin
      // The specification computes stops for TDO room here, by design: shown, not judged.
      $display("FIGURE throughput_capture_half_%0d tck_stops=%0d (no target) bits=%0d cycles=%0d",
               half, shift_stops, shift_bits, posedges - t0);
    end
    foreach (tdo[i])
      if (i >= kept.size() || kept[i] !== tdo[i]) begin
        fail($sformatf(
             "captured word %0d: %08x, expected %08x", i, i < kept.size() ? kept[i] : 32'hx, tdo[i]
             ));
        break;
      end
    wait_idle();
    write_reg(8'h00, 32'h0000_0010);
    exp_half = 16;
  endtask

  // ------------------------------------------------------------------ edge sweeps
  // Frames whose pin changes sit on chosen clk_sys edges: a change made a
  // fixed phase after edge n - 1 is first sampled by the synchronizers at edge
  // n and acts at n + 2, one more when a synchronizer resolves late.
  // cs_n and SCLK pass equal paths, so an offset between their first samples
  // is their offset in the block, within SYNC_SLACK either way.
  localparam int SYNC_SLACK = 1;
  localparam int EDGE_HALF = 8;  // SCLK phase, clk_sys / 16
  localparam int EDGE_CSS = 10;  // cs_n low to the first SCLK edge (tCSS >= 8)
  localparam int EDGE_MOSI_LAG = 3;  // MOSI moves 3 cycles after the fall: setup 5, hold 11
  localparam int EDGE_RECORD_WAIT = 40;  // cycles from cs_n high to the record's check
  localparam int SWEEP_TIMEOUT = 4;  // FRAME_TIMEOUT of the time-out sweep (legal at / 16)
  localparam int SWEEP_WINDOW = 12;  // positions each side of the predicted time-out edge
  localparam int SWEEP_CLOSE_AFTER = 60;  // cs_n high this long after the window's end
  localparam int END_BEFORE = 4;  // cs_n rise from 4 cycles before the 8th rise
  localparam int END_AFTER = 6;  // to 6 cycles after it
  localparam logic [15:0] RESET_TIMEOUT_VALUE = 16'd1024;
  localparam logic [7:0] ADDR_FRAME_TIMEOUT = 8'h03;
  localparam logic [3:0] REC_LINK = 4'h2;

  int edge_phase = 1;  // units after an edge at which this frame's pins change

  // Waits so that pins changed on return are first sampled at edge pin_edge
  // (posedges counts the edges); called between edges.
  task automatic pins_at(input longint pin_edge);
    if (posedges >= pin_edge) begin
      fail($sformatf("host change for edge %0d made after edge %0d", pin_edge, posedges));
      return;
    end
    while (posedges < pin_edge - 1) begin
      @(posedge clk_sys);
      #(edge_phase);
    end
  endtask

  // An offset in edges, signed ("+2", "-1", "+0").
  function automatic string offset_text(input int offset);
    return (offset < 0) ? $sformatf("%0d", offset) : $sformatf("+%0d", offset);
  endfunction

  // A host rise inside the frame: MISO sampled, then SCLK high.
  task automatic host_rise(output logic rx_bit);
    if (!miso_oe) fail("miso_oe low at a rise in the frame");
    rx_bit = miso;
    sclk   = 1'b1;
  endtask

  // Opens a frame (cs_n first sampled low at cs_edge) and sends the first 7
  // bits of op_byte at clk_sys / 16; then the 8th bit's fall and its MOSI,
  // SCLK left low: the caller places the 8th rise. rx[7:1] are MISO at the
  // rises.
  task automatic edge_open_opcode(input logic [7:0] op_byte, output longint cs_edge,
                                  output logic [7:0] rx);
    longint rise_at;
    if (sclk != spi_mode3) begin
      sclk = spi_mode3;
      tick(4);
    end
    edge_phase = $urandom_range(1, CYC - 1);
    @(posedge clk_sys);
    #(edge_phase);
    cs_edge = posedges + 2;
    pins_at(cs_edge);
    cs_n = 1'b0;
    n_frames++;
    rx = 8'h00;
    for (int j = 0; j < 8; j++) begin
      rise_at = cs_edge + EDGE_CSS + EDGE_HALF + 2 * EDGE_HALF * j;
      if (j > 0 || spi_mode3) begin
        pins_at(rise_at - EDGE_HALF);
        sclk = 1'b0;
      end
      pins_at(rise_at - EDGE_HALF + EDGE_MOSI_LAG);
      mosi = op_byte[7-j];
      if (j == 7) break;
      pins_at(rise_at);
      host_rise(rx[7-j]);
    end
  endtask

  // The edge of the 8th rise when it follows the 7th at the normal period.
  function automatic longint on_time_rise8(input longint cs_edge);
    return cs_edge + EDGE_CSS + EDGE_HALF + 14 * EDGE_HALF;
  endfunction

  // Status byte at the rises against the model (bits outside sampled_mask not sent).
  task automatic check_edge_status(input logic [7:0] rx, input logic [7:0] st_value,
                                   input logic [7:0] st_mask, input logic [7:0] sampled_mask,
                                   input string what);
    if (((rx ^ st_value) & st_mask & sampled_mask) != 0)
      fail($sformatf(
           "%s: status byte %02x, model %02x mask %02x", what, rx, st_value, st_mask & sampled_mask
           ));
    n_bytes_checked++;
  endtask

  // A frame error in the model: flag, counter, LAST_OK.
  task automatic model_frame_error(input int code);
    m_flags[code-1] = 1'b1;
    if (m_count[code-1] != 8'd255) m_count[code-1]++;
    m_last_ok = 1'b0;
  endtask

  // A STATUS and a NOP after the sweeps, both taken.
  task automatic good_frames_after_sweeps();
    status();
    if (frame_err != E_NONE) fail($sformatf("STATUS after the sweeps not taken: %0d", frame_err));
    nop();
    if (frame_err != E_NONE) fail($sformatf("NOP after the sweeps not taken: %0d", frame_err));
  endtask

  // The frame's one link record, consumed here: the sweeps check it exactly
  // themselves (their expected bits lie within the synchronizers' slack), so
  // the model's queue must hold nothing that this could overtake.
  task automatic take_link_record(input string what, output logic [31:0] rec, output bit got);
    tick(EDGE_RECORD_WAIT);
    got = 1'b0;
    rec = 32'h0;
    if (exp_link_data.size() != 0) fail($sformatf("%s: model records pending", what));
    if (rec_link_q.size() != 1)
      fail($sformatf("%s: %0d link records for one frame, expected 1", what, rec_link_q.size()));
    if (rec_link_q.size() > 0) begin
      rec = rec_link_q.pop_front();
      got = 1'b1;
    end
    rec_link_q = {};  // extras already failed; the next frame starts clean
  endtask

  // One sweep of the opcode byte's 8th rise across the time-out edge. The
  // time-out edge is the (256 x FRAME_TIMEOUT + 1)-th after the opening
  // edge; the rise counts when it acts before that edge. With cs_n first
  // sampled at c and the rise at c + d, equal latency counts it for
  // d < timeout_edges; one synchronizer late either way moves that by one.
  task automatic timeout_sweep(input logic [7:0] op_byte, inout int n_positions,
                               inout int n_checked);
    int timeout_edges;
    int sure_8_up_to;
    int sure_7_from;
    int prev_bits;
    int last_8;
    int first_7;
    timeout_edges = 256 * SWEEP_TIMEOUT + 1;
    sure_8_up_to = timeout_edges - 1 - SYNC_SLACK;
    sure_7_from = timeout_edges + SYNC_SLACK;
    prev_bits = -1;
    last_8 = -1;
    first_7 = -1;
    for (int d = timeout_edges - SWEEP_WINDOW; d <= timeout_edges + SWEEP_WINDOW; d++) begin
      longint cs_edge;
      longint rise8;
      logic [7:0] rx;
      logic [7:0] st_value;
      logic [7:0] st_mask;
      logic [31:0] rec;
      logic [7:0] exp_op;
      logic byte1_bit7;
      bit got;
      int bits;
      string what;
      what = $sformatf("timeout_edge mode %0d op %02x rise at +%0d", spi_mode3 ? 3 : 0, op_byte, d);
      model_status(st_value, st_mask);
      edge_open_opcode(op_byte, cs_edge, rx);
      rise8 = cs_edge + d;
      pins_at(rise8);
      host_rise(rx[0]);
      byte1_bit7 = 1'b0;
      if (!spi_mode3) begin
        pins_at(rise8 + EDGE_HALF);
        sclk = 1'b0;
        // MISO is stable from 4 cycles after the fall.
        pins_at(rise8 + EDGE_HALF + 5);
        byte1_bit7 = miso;
      end
      pins_at(cs_edge + timeout_edges + SWEEP_WINDOW + SWEEP_CLOSE_AFTER);
      cs_n = 1'b1;
      mosi = 1'b0;
      n_positions++;
      check_edge_status(rx, st_value, st_mask, 8'hFF, what);
      model_frame_error(E_TIMEOUT);
      take_link_record(what, rec, got);
      if (!got) continue;
      n_checked++;
      bits   = int'(rec[11:0]);
      exp_op = (bits >= 8) ? op_byte : 8'h00;
      if (rec[31:28] != REC_LINK || rec[27] != 1'b0 || rec[26:20] != 7'(E_TIMEOUT))
        fail($sformatf("%s: record %08x not LINK, lost 0, TIMEOUT", what, rec));
      if (rec[19:12] != exp_op)
        fail($sformatf(
             "%s: record %08x, opcode field %02x with %0d bits, expected %02x",
             what,
             rec,
             rec[19:12],
             bits,
             exp_op
             ));
      if (bits != 7 && bits != 8)
        fail($sformatf("%s: record %08x, bits %0d not 7 or 8", what, rec, bits));
      if (d <= sure_8_up_to && bits != 8)
        fail($sformatf(
             "%s: record %08x, bits %0d; the rise acts before the time-out", what, rec, bits));
      if (d >= sure_7_from && bits != 7)
        fail($sformatf(
             "%s: record %08x, bits %0d; the rise acts after the time-out", what, rec, bits));
      if (prev_bits >= 0 && bits > prev_bits)
        fail($sformatf("%s: bits %0d after %0d one position earlier", what, bits, prev_bits));
      // From the next byte on MISO is 0x00: byte 1 once the opcode byte is complete.
      if (!spi_mode3 && bits == 8 && byte1_bit7 !== 1'b0)
        fail($sformatf("%s: MISO byte 1 bit 7 is %b after the opcode byte", what, byte1_bit7));
      if (bits == 8) last_8 = d;
      if (bits == 7 && first_7 < 0) first_7 = d;
      prev_bits = bits;
    end
    if (last_8 < 0 || first_7 < 0)
      fail($sformatf(
           "timeout_edge mode %0d op %02x: the sweep did not cross the edge",
           spi_mode3 ? 3 : 0,
           op_byte
           ));
    $display(
        "timeout_edge: mode %0d op %02x: bits 8 up to the rise sampled at +%0d, 7 from +%0d %s",
        spi_mode3 ? 3 : 0, op_byte, last_8, first_7,
        $sformatf("(cs_n sampled at +0; taken at T%s / T%s with equal latency)", offset_text(
                  last_8 - timeout_edges), offset_text(first_7 - timeout_edges)));
  endtask

  // The opcode byte's 8th rise swept across the time-out edge, FRAME_TIMEOUT
  // 4, both modes, a known and an unknown opcode byte.
  task automatic run_timeout_edge();
    int n_positions;
    int n_checked;
    n_positions = 0;
    n_checked   = 0;
    set_ratio(80, 80, 0);
    spi_mode3 = 1'b0;
    write_reg(ADDR_FRAME_TIMEOUT, 32'(SWEEP_TIMEOUT));
    tick(EDGE_RECORD_WAIT);
    check_records();  // the records so far, against the model, before the sweep consumes its own
    for (int mode = 0; mode < 2; mode++) begin
      spi_mode3 = mode[0];
      timeout_sweep({1'b1, OP_WRITE_REG}, n_positions, n_checked);
      timeout_sweep(8'h87, n_positions, n_checked);
    end
    spi_mode3 = 1'b0;
    write_reg(ADDR_FRAME_TIMEOUT, 32'(RESET_TIMEOUT_VALUE));
    check_registers();
    good_frames_after_sweeps();
    $display("timeout_edge: %0d positions, %0d records checked", n_positions, n_checked);
  endtask

  // One sweep of cs_n's rise across the opcode byte's 8th rise (bad input: a
  // tCSH violation). The rise counts when it acts before cs_n's rise; with
  // the 8th rise sampled at r and cs_n's rise at r + e, e <= -2 cuts it and
  // e >= 2 keeps it whatever the synchronizers do; in between either.
  // Judged in order: LENGTH below 8 bits (opcode field 0), then BAD_OP for an
  // unknown opcode byte, else LENGTH (a 1-byte frame) with the byte.
  task automatic end_sweep(input logic [7:0] op_byte, inout int n_positions, inout int n_checked);
    int prev_bits;
    int first_8;
    bit seen_7;
    prev_bits = -1;
    first_8 = END_AFTER + 1;
    seen_7 = 1'b0;
    for (int e = -END_BEFORE; e <= END_AFTER; e++) begin
      longint cs_edge;
      longint rise8;
      longint fall_edge;
      logic [7:0] rx;
      logic [7:0] st_value;
      logic [7:0] st_mask;
      logic [31:0] rec;
      logic [31:0] exp_rec;
      int exp_code;
      bit got;
      int bits;
      string what;
      what = $sformatf("end_edge mode %0d op %02x cs_n rise at %s", spi_mode3 ? 3 : 0, op_byte,
                       offset_text(e));
      model_status(st_value, st_mask);
      edge_open_opcode(op_byte, cs_edge, rx);
      rise8 = on_time_rise8(cs_edge);
      if (e < 0) begin
        pins_at(rise8 + e);
        cs_n = 1'b1;
        pins_at(rise8);
        sclk = 1'b1;  // after the frame: no MISO sample
      end else begin
        pins_at(rise8);
        host_rise(rx[0]);
        pins_at(rise8 + e);
        cs_n = 1'b1;
      end
      if (!spi_mode3) begin
        fall_edge = rise8 + EDGE_HALF;
        if (rise8 + e + 4 > fall_edge) fall_edge = rise8 + e + 4;
        pins_at(fall_edge);
        sclk = 1'b0;
      end
      mosi = 1'b0;
      n_positions++;
      check_edge_status(rx, st_value, st_mask, (e < 0) ? 8'hFE : 8'hFF, what);
      take_link_record(what, rec, got);
      if (!got) continue;
      n_checked++;
      bits = int'(rec[11:0]);
      if (bits < 8) exp_code = E_LENGTH;
      else if (!known_op(op_byte[6:0])) exp_code = E_BAD_OP;
      else exp_code = E_LENGTH;
      model_frame_error(exp_code);
      exp_rec = {REC_LINK, 1'b0, 7'(exp_code), (bits >= 8) ? op_byte : 8'h00, 12'(bits)};
      if (bits != 7 && bits != 8)
        fail($sformatf("%s: record %08x, bits %0d not 7 or 8", what, rec, bits));
      else if (rec !== exp_rec)
        fail($sformatf("%s: record %08x, expected %08x", what, rec, exp_rec));
      if (e <= -1 - SYNC_SLACK && bits != 7)
        fail($sformatf("%s: record %08x, bits %0d; cs_n rose before the 8th rise", what, rec, bits
             ));
      if (e >= 1 + SYNC_SLACK && bits != 8)
        fail($sformatf("%s: record %08x, bits %0d; cs_n rose after the 8th rise", what, rec, bits));
      if (prev_bits >= 0 && bits < prev_bits)
        fail($sformatf("%s: bits %0d after %0d one position earlier", what, bits, prev_bits));
      if (bits == 7) seen_7 = 1'b1;
      if (bits == 8 && e < first_8) first_8 = e;
      prev_bits = bits;
    end
    if (!seen_7 || first_8 > END_AFTER)
      fail($sformatf(
           "end_edge mode %0d op %02x: the sweep did not cross the 8th rise",
           spi_mode3 ? 3 : 0,
           op_byte
           ));
    $display("end_edge: mode %0d op %02x: bits 8 from cs_n's rise sampled at %s of the 8th rise",
             spi_mode3 ? 3 : 0, op_byte, offset_text(first_8));
  endtask

  // cs_n's rise swept across the opcode byte's 8th rise, both modes, a known
  // and an unknown opcode byte; then an EMPTY frame and good frames.
  task automatic run_end_edge();
    int n_positions;
    int n_checked;
    n_positions = 0;
    n_checked   = 0;
    tick(EDGE_RECORD_WAIT);
    check_records();  // the records so far, against the model, before the sweep consumes its own
    for (int mode = 0; mode < 2; mode++) begin
      spi_mode3 = mode[0];
      end_sweep({1'b1, OP_WRITE_REG}, n_positions, n_checked);
      end_sweep(8'hFF, n_positions, n_checked);
    end
    spi_mode3 = 1'b0;
    set_ratio(80, 80, 0);
    frame({1'b0, OP_NOP}, no_bytes, 0);  // no SCLK edge: EMPTY, through the model's queue
    if (frame_err != E_EMPTY) fail($sformatf("frame without SCLK judged %0d", frame_err));
    good_frames_after_sweeps();
    $display("end_edge: %0d positions, %0d records checked", n_positions, n_checked);
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    if ($value$plusargs("test=%s", test_name)) begin
    end
    $display("tb_spi2jtag_top test=%s", test_name);
    model_reset();
    // Power-up: both resets, the board's as long as the block's.
    tick(1);
    @(negedge clk_sys);
    por_trst_n = 1'b0;
    tick(1);
    repeat (10) begin
      tick(4);
      @(negedge clk_sys);
      por_tck = ~por_tck;
    end
    tick($urandom_range(4, 10));
    @(negedge clk_sys);
    scan_rst = 1'b0;
    tick(6);
    @(negedge clk_sys);
    por_done = 1'b1;
    tick($urandom_range(0, 4));
    @(negedge clk_sys);
    rst_sys = 1'b0;
    tick(10);
    begin
      string rest;
      rest = {test_name, ","};
      while (rest.len() > 0) begin
        int comma;
        string name;
        comma = 0;
        while (rest[comma] != ",") comma++;
        name = rest.substr(0, comma - 1);
        rest = rest.substr(comma + 1, rest.len() - 1);
        $display("scenario %s from cycle %0d", name, posedges);
        case (name)
          "crc": run_crc();
          "link": run_link();
          "scan": run_scan();
          "errors": run_errors();
          "ack": run_ack();
          "reset": run_reset();
          "stall": run_stall();
          "throughput": run_throughput();
          "timeout_edge": run_timeout_edge();
          "end_edge": run_end_edge();
          default: fail($sformatf("unknown scenario %s", name));
        endcase
      end
    end
    tick(200);
    // Every record the model expected, in order, and no other.
    check_records();
    $display("checked: %0d frames, %0d MISO bytes, %0d MISO changes timed, %0d records", n_frames,
             n_bytes_checked, n_miso_edges, n_records);
    if (errors == 0) $display("PASS tb_spi2jtag_top test=%s", test_name);
    else $display("FAIL tb_spi2jtag_top test=%s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
