// Record arbiter: merges N_IN record streams of clk_sys onto m_evt with fixed
// priority, input 0 highest, through an output register. m_valid and m_data
// are flop outputs, so no path runs from m_ready or any input to them.

module vox_evt_arb #(
    parameter integer N_IN = 3
) (
    input  wire               clk_sys,
    input  wire               rst_sys,
    input  wire [   N_IN-1:0] s_valid,
    output wire [   N_IN-1:0] s_ready,
    input  wire [32*N_IN-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [       31:0] m_data
);

  localparam integer DATA_WIDTH = 32;
  localparam integer N_IN_MAX = 8;
  localparam [N_IN-1:0] INPUT_ONE = 1;

  generate
    if (N_IN < 1 || N_IN > N_IN_MAX) begin : g_bad_n_in
      vox_param_error_evt_arb_n_in_must_be_1_to_8 u_param_error ();
    end
  endgenerate

  reg m_valid_reg;
  reg m_valid_next;
  reg [DATA_WIDTH-1:0] m_data_reg;
  reg [DATA_WIDTH-1:0] m_data_next;

  // The output register takes a record when it is empty or being emptied in
  // this cycle; this gives one record a cycle while the sink stays ready.
  wire load_slot = ~m_valid_reg | m_ready;

  // The lowest-numbered valid input wins: a block puts the sources that can
  // only drop first and its config records, which wait without loss, last.
  // valid & -valid keeps the lowest set bit, so the grant is one-hot or zero.
  wire [N_IN-1:0] grant = s_valid & (~s_valid + INPUT_ONE);
  wire grant_any = |s_valid;

  assign s_ready = grant & {N_IN{load_slot}};

  // One-hot AND-OR select of the granted input's record.
  reg [DATA_WIDTH-1:0] granted_data;
  integer input_index;

  always @(*) begin
    granted_data = {DATA_WIDTH{1'b0}};
    for (input_index = 0; input_index < N_IN; input_index = input_index + 1) begin
      granted_data = granted_data |
          (s_data[DATA_WIDTH*input_index+:DATA_WIDTH] & {DATA_WIDTH{grant[input_index]}});
    end
  end

  always @(*) begin
    m_valid_next = m_valid_reg;
    m_data_next  = m_data_reg;
    if (load_slot) begin
      m_valid_next = grant_any;
      if (grant_any) begin
        m_data_next = granted_data;
      end
    end
  end

  // The data register is reset as well, so that m_data is known from reset
  // on, though it means nothing while m_valid is low.
  always @(posedge clk_sys) begin
    if (rst_sys) begin
      m_valid_reg <= 1'b0;
      m_data_reg  <= {DATA_WIDTH{1'b0}};
    end else begin
      m_valid_reg <= m_valid_next;
      m_data_reg  <= m_data_next;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
