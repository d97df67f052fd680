// vox_jtag_master TDO unit: the sample-delay setting, the TDO synchronizer,
// the sampler, the packing register and the m_tdo output register, and the
// TDO-room flag that lets a captured bit start.

module vox_jtag_master_tdo (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire [15:0] cfg_sample_dly,
    input  wire        settings_load,
    input  wire        tdo,
    // Period timing and the bit being started
    input  wire        period_start,
    input  wire        rise_now,
    input  wire        high_end_now,
    input  wire        bit_capture,
    input  wire        bit_last,
    // TDO words
    output wire        m_tdo_valid,
    input  wire        m_tdo_ready,
    output wire [31:0] m_tdo_data,
    output wire        tdo_room,
    output wire        sample_pending
);

  `include "vox_jtag_master_defs.vh"

  reg  [15:0] sample_dly_reg;
  reg         sample_dly_is_one_reg;
  // The period in progress: captured, and last bit of its SHIFT.
  reg         cur_capture_reg;
  reg         cur_last_reg;
  reg         pending_reg;
  reg         pending_next;
  reg  [15:0] dly_count_reg;
  reg  [15:0] dly_count_next;
  // "The delay ends at the next edge", registered from dly_count_reg == 2.
  reg         dly_due_reg;
  reg         dly_due_next;
  reg  [31:0] pack_reg;
  reg  [31:0] pack_next;
  reg         pack_full_reg;
  reg         pack_full_next;
  reg  [ 4:0] pos_reg;
  reg  [ 4:0] pos_next;
  reg         out_valid_reg;
  reg         out_valid_next;
  reg  [31:0] out_data_reg;
  reg  [31:0] out_data_next;

  wire        tdo_sync;
  wire        sample_now;
  wire        sample_completes;
  wire        out_free;
  wire [31:0] pack_with_bit;

  vox_sync_bit #(
      .STAGES(JM_TDO_SYNC_STAGES)
  ) u_tdo_sync (
      .clk(clk_sys),
      .d  (tdo),
      .q  (tdo_sync)
  );

  always @(posedge clk_sys) begin
    if (rst_sys || settings_load) begin
      sample_dly_reg        <= (cfg_sample_dly == 16'd0) ? 16'd1 : cfg_sample_dly;
      sample_dly_is_one_reg <= (cfg_sample_dly <= 16'd1);
    end
  end

  // The sample is taken min(D, H) edges after the rise: at the end of the
  // delay, or at the end of the high phase if that comes first.
  assign sample_now = pending_reg && (dly_due_reg || high_end_now);
  assign sample_completes = (pos_reg == JM_WORD_LAST_POS) || cur_last_reg;
  assign out_free = !out_valid_reg || m_tdo_ready;
  assign pack_with_bit = pack_reg | ({31'd0, tdo_sync} << pos_reg);
  // At most two words not yet taken: m_tdo and a complete packing register.
  assign tdo_room = !pack_full_reg && !(out_valid_reg && pending_reg && sample_completes);
  assign sample_pending = pending_reg;

  always @(*) begin
    pending_next   = pending_reg;
    dly_count_next = dly_count_reg - 16'd1;
    dly_due_next   = (dly_count_reg == 16'd2);
    pack_next      = pack_reg;
    pack_full_next = pack_full_reg;
    pos_next       = pos_reg;
    out_valid_next = out_valid_reg;
    out_data_next  = out_data_reg;

    if (rise_now) begin
      pending_next   = cur_capture_reg;
      dly_count_next = sample_dly_reg;
      dly_due_next   = sample_dly_is_one_reg;
    end else if (!pending_reg) begin
      dly_count_next = dly_count_reg;
      dly_due_next   = 1'b0;
    end

    // Output register: the word taken leaves room for a complete packing
    // register.
    if (out_valid_reg && m_tdo_ready) begin
      out_valid_next = pack_full_reg;
      if (pack_full_reg) begin
        out_data_next  = pack_reg;
        pack_next      = 32'd0;
        pack_full_next = 1'b0;
      end
    end

    if (sample_now) begin
      pending_next = 1'b0;
      if (sample_completes) begin
        pos_next = 5'd0;
        if (out_free) begin
          out_valid_next = 1'b1;
          out_data_next  = pack_with_bit;
          pack_next      = 32'd0;
        end else begin
          pack_next      = pack_with_bit;
          pack_full_next = 1'b1;
        end
      end else begin
        pos_next  = pos_reg + 5'd1;
        pack_next = pack_with_bit;
      end
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      cur_capture_reg <= 1'b0;
      cur_last_reg    <= 1'b0;
    end else if (period_start) begin
      cur_capture_reg <= bit_capture;
      cur_last_reg    <= bit_last;
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      pending_reg   <= 1'b0;
      dly_count_reg <= 16'd0;
      dly_due_reg   <= 1'b0;
      pack_reg      <= 32'd0;
      pack_full_reg <= 1'b0;
      pos_reg       <= 5'd0;
      out_valid_reg <= 1'b0;
      out_data_reg  <= 32'd0;
    end else begin
      pending_reg   <= pending_next;
      dly_count_reg <= dly_count_next;
      dly_due_reg   <= dly_due_next;
      pack_reg      <= pack_next;
      pack_full_reg <= pack_full_next;
      pos_reg       <= pos_next;
      out_valid_reg <= out_valid_next;
      out_data_reg  <= out_data_next;
    end
  end

  assign m_tdo_valid = out_valid_reg;
  assign m_tdo_data  = out_data_reg;

endmodule
