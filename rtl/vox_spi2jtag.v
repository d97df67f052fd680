// vox_spi2jtag: SPI-to-JTAG master, an SPI target in front of the common JTAG
// master engine. Top level: ports, parameters, elaboration-time parameter
// checks and unit instances only. See doc/vox_spi2jtag.rst for behaviour.

module vox_spi2jtag #(
    parameter integer RESET_HALF       = 16,
    parameter integer RESET_SAMPLE_DLY = 4,
    parameter integer RESET_TIMEOUT    = 1024
) (
    // System clock and synchronous reset
    input  wire        clk_sys,
    input  wire        rst_sys,
    // SPI target pins
    input  wire        sclk,
    input  wire        cs_n,
    input  wire        mosi,
    output wire        miso,
    output wire        miso_oe,
    // Interrupt level
    output wire        irq,
    // Event record stream
    output wire        m_evt_valid,
    input  wire        m_evt_ready,
    output wire [31:0] m_evt_data,
    // TAP pins
    output wire        tck,
    output wire        tms,
    output wire        tdi,
    output wire        trst_n,
    input  wire        tdo
);

  `include "vox_spi2jtag_defs.vh"

  localparam integer MAX_SETTING = 65535;
  localparam integer MIN_HALF = 4;
  // A nonzero time-out below 4 units (1,024 cycles) is shorter than a
  // WRITE_REG at SCLK = clk_sys / 16: no frame could ever raise it.
  localparam integer MIN_TIMEOUT = 4;

  // Elaboration-time parameter checks. Verilog-2005 has no $error in a
  // generate block, so an illegal setting instances a module that does not
  // exist and whose name states the rule.
  generate
    if (RESET_HALF < MIN_HALF || RESET_HALF > MAX_SETTING) begin : g_bad_half
      vox_spi2jtag_param_error_reset_half_must_be_4_to_65535 u_param_error ();
    end
    if (RESET_SAMPLE_DLY < 1 || RESET_SAMPLE_DLY > MAX_SETTING) begin : g_bad_sample_dly
      vox_spi2jtag_param_error_reset_sample_dly_must_be_1_to_65535 u_param_error ();
    end
    if (RESET_TIMEOUT < 0 || (RESET_TIMEOUT > 0 && RESET_TIMEOUT < MIN_TIMEOUT) ||
        RESET_TIMEOUT > MAX_SETTING) begin : g_bad_timeout
      vox_spi2jtag_param_error_reset_timeout_must_be_0_or_4_to_65535 u_param_error ();
    end
  endgenerate

  localparam [15:0] RESET_HALF_VALUE = RESET_HALF[15:0];
  localparam [15:0] RESET_SAMPLE_DLY_VALUE = RESET_SAMPLE_DLY[15:0];
  localparam [15:0] RESET_TIMEOUT_VALUE = RESET_TIMEOUT[15:0];

  wire        start_now;
  wire        end_now;
  wire        byte_done;
  wire [ 7:0] rx_byte;
  wire [ 9:0] byte_index;
  wire [12:0] bit_count;
  wire        any_edge;
  wire        crc_ok;
  wire [ 7:0] tx_crc;
  wire [ 7:0] tx_next;
  wire [ 7:0] status_byte;
  wire        spec_we;
  wire [ 4:0] spec_index;
  wire [31:0] spec_data;
  wire        cmd_commit;
  wire [ 5:0] cmd_commit_words;
  wire [ 5:0] cmd_level;
  wire [ 5:0] cmd_free;
  wire        cmd_valid;
  wire        cmd_ready;
  wire [31:0] cmd_data;
  wire [ 4:0] tdo_offset;
  wire [31:0] tdo_rdata;
  wire        tdo_pop;
  wire [ 5:0] tdo_pop_words;
  wire [ 5:0] tdo_level;
  wire        tdo_valid;
  wire        tdo_ready;
  wire [31:0] tdo_data;
  wire [15:0] frame_timeout;
  wire        reg_we;
  wire [ 7:0] reg_addr;
  wire [31:0] reg_wdata;
  wire [31:0] reg_rdata;
  wire [ 4:0] status_sel;
  wire [ 7:0] status_sel_byte;
  wire        err_valid;
  wire [ 3:0] err_code;
  wire [ 7:0] err_op;
  wire [12:0] err_bits;
  wire [15:0] good_count;
  wire        read_seq;
  wire [ 5:0] pending_words;
  wire        pending_ackable;
  wire [15:0] tck_half;
  wire [15:0] sample_dly;
  wire        engine_err_clear;
  wire        engine_err_valid;
  wire        engine_err_ready;
  wire [31:0] engine_err_data;
  wire [ 3:0] tap_state;
  wire        engine_idle;
  wire        engine_stalled;
  wire        engine_error;
  wire        link_rec_valid;
  wire        link_rec_ready;
  wire [31:0] link_rec_data;

  vox_spi2jtag_spi u_spi (
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .sclk       (sclk),
      .cs_n       (cs_n),
      .mosi       (mosi),
      .miso       (miso),
      .miso_oe    (miso_oe),
      .start_now  (start_now),
      .end_now    (end_now),
      .byte_done  (byte_done),
      .rx_byte    (rx_byte),
      .byte_index (byte_index),
      .bit_count  (bit_count),
      .any_edge   (any_edge),
      .crc_ok     (crc_ok),
      .tx_crc     (tx_crc),
      .status_byte(status_byte),
      .tx_next    (tx_next)
  );

  vox_spi2jtag_frame u_frame (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .start_now       (start_now),
      .end_now         (end_now),
      .byte_done       (byte_done),
      .rx_byte         (rx_byte),
      .byte_index      (byte_index),
      .bit_count       (bit_count),
      .any_edge        (any_edge),
      .crc_ok          (crc_ok),
      .tx_crc          (tx_crc),
      .tx_next         (tx_next),
      .cmd_free        (cmd_free),
      .tdo_level       (tdo_level),
      .spec_we         (spec_we),
      .spec_index      (spec_index),
      .spec_data       (spec_data),
      .cmd_commit      (cmd_commit),
      .cmd_commit_words(cmd_commit_words),
      .tdo_offset      (tdo_offset),
      .tdo_rdata       (tdo_rdata),
      .tdo_pop         (tdo_pop),
      .tdo_pop_words   (tdo_pop_words),
      .frame_timeout   (frame_timeout),
      .reg_we          (reg_we),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_rdata       (reg_rdata),
      .status_sel      (status_sel),
      .status_sel_byte (status_sel_byte),
      .err_valid       (err_valid),
      .err_code        (err_code),
      .err_op          (err_op),
      .err_bits        (err_bits),
      .good_count      (good_count),
      .read_seq        (read_seq),
      .pending_words   (pending_words),
      .pending_ackable (pending_ackable)
  );

  vox_spi2jtag_cmd_fifo u_cmd_fifo (
      .clk_sys     (clk_sys),
      .rst_sys     (rst_sys),
      .spec_we     (spec_we),
      .spec_index  (spec_index),
      .spec_data   (spec_data),
      .commit      (cmd_commit),
      .commit_words(cmd_commit_words),
      .m_cmd_valid (cmd_valid),
      .m_cmd_ready (cmd_ready),
      .m_cmd_data  (cmd_data),
      .level       (cmd_level),
      .free        (cmd_free)
  );

  vox_spi2jtag_tdo_fifo u_tdo_fifo (
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .s_tdo_valid(tdo_valid),
      .s_tdo_ready(tdo_ready),
      .s_tdo_data (tdo_data),
      .read_offset(tdo_offset),
      .read_data  (tdo_rdata),
      .pop        (tdo_pop),
      .pop_words  (tdo_pop_words),
      .level      (tdo_level)
  );

  wire engine_rec_taken = engine_err_valid && engine_err_ready;

  vox_spi2jtag_regs #(
      .RESET_HALF      (RESET_HALF_VALUE),
      .RESET_SAMPLE_DLY(RESET_SAMPLE_DLY_VALUE),
      .RESET_TIMEOUT   (RESET_TIMEOUT_VALUE)
  ) u_regs (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .reg_we          (reg_we),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_rdata       (reg_rdata),
      .err_valid       (err_valid),
      .err_code        (err_code),
      .err_op          (err_op),
      .err_bits        (err_bits),
      .engine_rec_taken(engine_rec_taken),
      .good_count      (good_count),
      .read_seq        (read_seq),
      .pending_words   (pending_words),
      .pending_ackable (pending_ackable),
      .cmd_level       (cmd_level),
      .cmd_free        (cmd_free),
      .tdo_level       (tdo_level),
      .tap_state       (tap_state),
      .engine_idle     (engine_idle),
      .engine_stalled  (engine_stalled),
      .engine_error    (engine_error),
      .status_sel      (status_sel),
      .status_sel_byte (status_sel_byte),
      .status_byte     (status_byte),
      .tck_half        (tck_half),
      .sample_dly      (sample_dly),
      .frame_timeout   (frame_timeout),
      .engine_err_clear(engine_err_clear),
      .irq             (irq),
      .m_rec_valid     (link_rec_valid),
      .m_rec_ready     (link_rec_ready),
      .m_rec_data      (link_rec_data)
  );

  vox_jtag_master #(
      .ERR_EVT_TYPE(S2J_EVT_ENGINE)
  ) u_engine (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .cfg_half        (tck_half),
      .cfg_sample_dly  (sample_dly),
      .s_cmd_valid     (cmd_valid),
      .s_cmd_ready     (cmd_ready),
      .s_cmd_data      (cmd_data),
      .m_tdo_valid     (tdo_valid),
      .m_tdo_ready     (tdo_ready),
      .m_tdo_data      (tdo_data),
      .m_err_valid     (engine_err_valid),
      .m_err_ready     (engine_err_ready),
      .m_err_data      (engine_err_data),
      .err_clear       (engine_err_clear),
      .status_tap_state(tap_state),
      .status_idle     (engine_idle),
      .status_stalled  (engine_stalled),
      .status_error    (engine_error),
      .tck             (tck),
      .tms             (tms),
      .tdi             (tdi),
      .trst_n          (trst_n),
      .tdo             (tdo)
  );

  // Input 0 highest: the link record register can only drop (its lost flag),
  // the engine waits for its record to be taken without loss.
  localparam integer EVT_ARB_INPUTS = 2;

  vox_evt_arb #(
      .N_IN(EVT_ARB_INPUTS)
  ) u_evt_arb (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid({engine_err_valid, link_rec_valid}),
      .s_ready({engine_err_ready, link_rec_ready}),
      .s_data ({engine_err_data, link_rec_data}),
      .m_valid(m_evt_valid),
      .m_ready(m_evt_ready),
      .m_data (m_evt_data)
  );

endmodule
