// vox_lbist result records: START at each start, then at the end of a run
// one PIN_FAIL per failing pin in pin order and the SUMMARY. One record
// register; nothing is dropped (the unit waits for the arbiter).

module vox_lbist_rec #(
    parameter integer N_BIDIR = 16
) (
    input  wire                 clk_sys,
    input  wire                 rst_sys,
    input  wire                 run_start,
    input  wire [          1:0] start_src,
    input  wire                 run_end,
    input  wire [          3:0] cause,
    input  wire [          9:0] first_fail,
    input  wire [          8:0] fail_count,
    input  wire [2*N_BIDIR-1:0] kinds,
    output wire                 sending,
    output wire                 m_rec_valid,
    input  wire                 m_rec_ready,
    output wire [         31:0] m_rec_data
);

  `include "vox_jtag_master_defs.vh"
  `include "vox_lbist_defs.vh"

  localparam [1:0] REC_IDLE = 2'd0;
  localparam [1:0] REC_WALK = 2'd1;
  localparam [1:0] REC_SUMMARY = 2'd2;
  localparam integer LAST_PIN_INT = N_BIDIR - 1;
  localparam [LB_PIN_WIDTH-1:0] LAST_PIN = LAST_PIN_INT[LB_PIN_WIDTH-1:0];

  reg [1:0] state_reg;
  reg [LB_PIN_WIDTH-1:0] pin_reg;
  reg rec_valid_reg;
  reg [31:0] rec_data_reg;

  wire slot_free = !rec_valid_reg || m_rec_ready;
  wire [1:0] pin_kind = kinds[2*pin_reg+:2];
  wire pin_failed = (pin_kind != LB_KIND_PASS);
  wire pass = (cause == LB_CAUSE_NONE);

  wire [31:0] start_record = {EVT_START, 1'b0, 7'h00, 18'h0, start_src};
  wire [31:0] pin_record = {EVT_PIN_FAIL, 1'b0, 5'h00, pin_kind, 12'h000, pin_reg};
  wire [31:0] summary_record = {
    EVT_SUMMARY, 1'b0, 2'b00, pass, cause, 1'b0, fail_count, first_fail
  };

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      state_reg     <= REC_IDLE;
      pin_reg       <= {LB_PIN_WIDTH{1'b0}};
      rec_valid_reg <= 1'b0;
      rec_data_reg  <= 32'h0;
    end else begin
      if (slot_free) begin
        rec_valid_reg <= 1'b0;
      end
      case (state_reg)
        REC_WALK: begin
          if (slot_free) begin
            if (pin_failed) begin
              rec_valid_reg <= 1'b1;
              rec_data_reg  <= pin_record;
            end
            if (pin_reg == LAST_PIN) begin
              state_reg <= REC_SUMMARY;
            end else begin
              pin_reg <= pin_reg + 1'b1;
            end
          end
        end
        REC_SUMMARY: begin
          if (slot_free) begin
            rec_valid_reg <= 1'b1;
            rec_data_reg  <= summary_record;
            state_reg     <= REC_IDLE;
          end
        end
        default: begin
          // A start comes only with the register free (START is refused
          // while records are sent).
          if (run_start) begin
            rec_valid_reg <= 1'b1;
            rec_data_reg  <= start_record;
          end else if (run_end) begin
            state_reg <= REC_WALK;
            pin_reg   <= {LB_PIN_WIDTH{1'b0}};
          end
        end
      endcase
    end
  end

  assign sending     = (state_reg != REC_IDLE) || rec_valid_reg;
  assign m_rec_valid = rec_valid_reg;
  assign m_rec_data  = rec_data_reg;

endmodule
