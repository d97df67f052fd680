// Bundle handshake: moves a WIDTH-bit word from a source clock to a
// destination clock as one unit. The source's 2-bit state is the request
// code, echoed back by the destination, which also acknowledges a take, so
// the source learns each word's fate for any order, overlap and length of
// the two resets, power-up included. See doc/vox_common.rst.

module vox_bundle_sync #(
    parameter integer WIDTH  = 32,
    parameter integer STAGES = 2
) (
    input  wire             src_clk,
    input  wire             src_rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             s_delivered,
    output wire             s_dropped,
    input  wire             dst_clk,
    input  wire             dst_rst,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  generate
    if (WIDTH < 1) begin : g_bad_width
      vox_param_error_bundle_sync_width_must_be_positive u_param_error ();
    end
    if (STAGES < 2) begin : g_bad_stages
      vox_param_error_bundle_sync_stages_must_be_at_least_2 u_param_error ();
    end
  endgenerate

  // Source states, which are also the request code {request, mark}: every
  // step changes one bit, so the destination sees the old or the new code.
  // Only a reset out of WORD changes both, and neither mix is WORD.
  localparam [1:0] CODE_IDLE = 2'b00;
  localparam [1:0] CODE_SYNC = 2'b01;
  localparam [1:0] CODE_WORD = 2'b10;
  localparam [1:0] CODE_CANCEL = 2'b11;

  // ------------------------------------------------------------ crossings
  // Every crossing starts at a flop of its side.
  reg  [1:0] code_reg;
  reg  [1:0] echo_reg;
  reg        dst_ack_reg;
  reg        dst_rst_reg;
  reg        src_rst_reg;

  wire [1:0] code_seen;
  wire [1:0] echo_seen;
  wire       ack_caught;
  wire       ack_seen;
  wire       dst_rst_caught;
  wire       dst_rst_seen;
  wire       src_rst_relayed;
  wire       src_rst_returned;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 2; bit_index = bit_index + 1) begin : g_code_sync
      vox_sync_bit #(
          .STAGES(STAGES)
      ) u_code_sync (
          .clk(dst_clk),
          .d  (code_reg[bit_index]),
          .q  (code_seen[bit_index])
      );
      vox_sync_bit #(
          .STAGES(STAGES)
      ) u_echo_sync (
          .clk(src_clk),
          .d  (echo_reg[bit_index]),
          .q  (echo_seen[bit_index])
      );
    end
  endgenerate

  // The acknowledge and the destination's reset are caught asynchronously:
  // a take followed at the next destination edge by dst_rst leaves an
  // acknowledge one destination cycle long, and a reset may be as short,
  // which a slower or stopped src_clk would otherwise miss. Each catch holds
  // until STAGES source edges after its input falls and is then synchronized
  // like any level.
  vox_reset_sync #(
      .STAGES(STAGES)
  ) u_ack_catch (
      .clk    (src_clk),
      .rst_in (dst_ack_reg),
      .rst_out(ack_caught)
  );

  vox_sync_bit #(
      .STAGES(STAGES)
  ) u_ack_sync (
      .clk(src_clk),
      .d  (ack_caught),
      .q  (ack_seen)
  );

  vox_reset_sync #(
      .STAGES(STAGES)
  ) u_dst_rst_catch (
      .clk    (src_clk),
      .rst_in (dst_rst_reg),
      .rst_out(dst_rst_caught)
  );

  vox_sync_bit #(
      .STAGES(STAGES)
  ) u_dst_rst_sync (
      .clk(src_clk),
      .d  (dst_rst_caught),
      .q  (dst_rst_seen)
  );

  // The source reset's round trip: the registered src_rst sets a catch on
  // dst_clk, whose output sets a catch on src_clk, both at once. So the
  // returned level is high from the edge after the reset (never a stale
  // low) and falls only STAGES destination edges after the reset ends, when
  // the code synchronizer holds codes of the reset source only, and then
  // STAGES source edges. It is set by the source's own reset and released by
  // a reset synchronizer, so it is read directly on src_clk.
  always @(posedge src_clk) begin
    src_rst_reg <= src_rst;
  end

  vox_reset_sync #(
      .STAGES(STAGES)
  ) u_src_rst_relay (
      .clk    (dst_clk),
      .rst_in (src_rst_reg),
      .rst_out(src_rst_relayed)
  );

  vox_reset_sync #(
      .STAGES(STAGES)
  ) u_src_rst_return (
      .clk    (src_clk),
      .rst_in (src_rst_relayed),
      .rst_out(src_rst_returned)
  );

  // ------------------------------------------------------------ source
  reg  [       1:0] code_next;
  reg  [ WIDTH-1:0] data_reg;
  reg  [STAGES-2:0] match_run_reg;

  wire              src_idle = (code_reg == CODE_IDLE);
  wire              src_word = (code_reg == CODE_WORD);
  wire              src_cancel = (code_reg == CODE_CANCEL);

  assign s_ready = src_idle & ~ack_seen & ~dst_rst_seen;

  // Gated by the reset itself: the state holds its power-up value until the
  // first edge that samples src_rst, and a word must not start there.
  wire              send = s_valid & s_ready & ~src_rst;

  // The echo shows the code the destination sees. A match counts at STAGES
  // edges in a row in one state, so neither a mix sampled while two echo
  // bits change together (the destination's reset) nor the echo
  // synchronizer's power-up content is taken for one.
  wire              echo_match = (echo_seen == code_reg);
  wire [STAGES-1:0] match_run_shift = {match_run_reg, echo_match};
  wire              echo_confirmed = &match_run_shift;

  // The acknowledge rises at least one destination edge before the echo of
  // the cancel does, and is seen no later: it is checked first.
  assign s_delivered = (src_word | src_cancel) & ack_seen;
  assign s_dropped   = src_cancel & ~ack_seen & echo_confirmed;

  always @* begin
    code_next = code_reg;
    case (code_reg)
      // After a cancel the destination has seen a code newer than any word
      // once it echoes SYNC. After a reset that echo may predate the reset:
      // it counts only once the reset's round trip has returned.
      CODE_SYNC: begin
        if (echo_confirmed && !ack_seen && !src_rst_returned) begin
          code_next = CODE_IDLE;
        end
      end
      CODE_IDLE: begin
        if (send) begin
          code_next = CODE_WORD;
        end
      end
      CODE_WORD: begin
        if (ack_seen) begin
          code_next = CODE_IDLE;
        end else if (dst_rst_seen) begin
          code_next = CODE_CANCEL;
        end
      end
      default: begin
        if (s_delivered || s_dropped) begin
          code_next = CODE_SYNC;
        end
      end
    endcase
  end

  always @(posedge src_clk) begin
    if (src_rst) begin
      code_reg      <= CODE_SYNC;
      match_run_reg <= {(STAGES - 1) {1'b0}};
    end else begin
      code_reg <= code_next;
      if (code_next == code_reg) begin
        match_run_reg <= match_run_shift[STAGES-2:0];
      end else begin
        match_run_reg <= {(STAGES - 1) {1'b0}};
      end
    end
  end

  // Data, not control: it changes only at a send, so it is stable from a
  // send until the word is delivered or dropped, and m_valid never shows it
  // before a send.
  always @(posedge src_clk) begin
    if (send) begin
      data_reg <= s_data;
    end
  end

  // ------------------------------------------------------------ destination
  reg               held_reg;
  reg               armed_reg;
  reg  [STAGES-2:0] low_run_reg;

  wire              code_word = (code_seen == CODE_WORD);
  wire              request_low = ~code_seen[1];
  wire [STAGES-1:0] low_run_shift = {low_run_reg, request_low};

  // After dst_rst a word is offered only once the request has been seen low
  // at STAGES edges in a row: one of them is then a sample of the source's
  // code, not the code synchronizer's power-up content, so a word taken
  // before the reset is never taken again and a source's power-up code is
  // never taken for a word.
  wire              armed_next = armed_reg | (&low_run_shift);

  // A word once offered stays offered until taken, whatever the source does.
  assign m_valid = ~dst_rst & armed_reg & ~dst_ack_reg & (held_reg | code_word);
  assign m_data  = data_reg;

  wire take = m_valid & m_ready;
  wire held_next = m_valid & ~m_ready;

  // The source sees the destination as reset until it is armed: it sends
  // nothing meanwhile, and cancels a word sent just before.
  always @(posedge dst_clk) begin
    dst_rst_reg <= dst_rst | ~armed_next;
  end

  always @(posedge dst_clk) begin
    if (dst_rst) begin
      dst_ack_reg <= 1'b0;
      held_reg    <= 1'b0;
      armed_reg   <= 1'b0;
      low_run_reg <= {(STAGES - 1) {1'b0}};
      echo_reg    <= CODE_IDLE;
    end else begin
      held_reg    <= held_next;
      armed_reg   <= armed_next;
      low_run_reg <= low_run_shift[STAGES-2:0];
      if (take) begin
        dst_ack_reg <= 1'b1;
      end else if (request_low) begin
        dst_ack_reg <= 1'b0;
      end
      // The echo takes WORD at the edge that first offers a word and keeps
      // it while the word is held, so the source cannot finish a cancel or
      // its reset, and change the data register, before the held word is
      // taken.
      if (!held_reg) begin
        echo_reg <= code_seen;
      end
    end
  end

endmodule
