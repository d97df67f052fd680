// Bound checker for the vox_fmon top level: minimum reset pulses of both
// domains, fault_sys following fault, the s_cfg and m_evt stream rules,
// record types on m_evt and reset values.

module vox_fmon_chk (
    input logic        clk_ref,
    input logic        rst_ref,
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        fault,
    input logic        fault_sys,
    input logic        s_cfg_valid,
    input logic        s_cfg_ready,
    input logic [31:0] s_cfg_data,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [31:0] m_evt_data
);

  localparam int RST_MIN_CYCLES = 4;
  // fault crosses through a 2-flop synchronizer: a level that clk_sys has
  // sampled unchanged at this many edges in a row, and at this one, has
  // reached fault_sys (one edge of margin for a sample taken at a
  // coincident clk_ref edge).
  localparam int FAULT_SETTLE_EDGES = 2;

  // Checker bookkeeping starts from 0: the first reset pulse is measured
  // whole.
  int unsigned rst_ref_run = 0;
  int unsigned rst_sys_run = 0;
  int unsigned fault_stable_run = 0;
  logic rst_ref_prev = 1'b0;
  logic rst_sys_prev = 1'b0;
  logic fault_prev = 1'b0;

  always @(posedge clk_ref) begin
    rst_ref_prev <= rst_ref;
    if (!rst_ref) rst_ref_run <= 0;
    else if (rst_ref_run < RST_MIN_CYCLES) rst_ref_run <= rst_ref_run + 1;
  end

  always @(posedge clk_sys) begin
    rst_sys_prev <= rst_sys;
    if (!rst_sys) rst_sys_run <= 0;
    else if (rst_sys_run < RST_MIN_CYCLES) rst_sys_run <= rst_sys_run + 1;
    fault_prev <= fault;
    if (fault != fault_prev) fault_stable_run <= 0;
    else if (fault_stable_run < FAULT_SETTLE_EDGES) fault_stable_run <= fault_stable_run + 1;
  end

  a_rst_ref_min_pulse :
  assert property (@(posedge clk_ref) rst_ref_prev && !rst_ref |-> rst_ref_run >= RST_MIN_CYCLES)
  else
    $error(
        "vox_fmon: rst_ref held %0d clk_ref cycles, at least %0d required",
        rst_ref_run,
        RST_MIN_CYCLES
    );

  a_rst_sys_min_pulse :
  assert property (@(posedge clk_sys) rst_sys_prev && !rst_sys |-> rst_sys_run >= RST_MIN_CYCLES)
  else
    $error(
        "vox_fmon: rst_sys held %0d clk_sys cycles, at least %0d required",
        rst_sys_run,
        RST_MIN_CYCLES
    );

  a_fault_sys_follows :
  assert property (@(posedge clk_sys)
      fault == fault_prev && fault_stable_run >= FAULT_SETTLE_EDGES |-> fault_sys == fault)
  else $error("vox_fmon: fault_sys %0b differs from a settled fault %0b", fault_sys, fault);

  a_s_cfg_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_cfg_valid && !s_cfg_ready |=> s_cfg_valid && $stable(
      s_cfg_data
  ))
  else $error("vox_fmon: s_cfg word withdrawn or changed before it was taken");

  a_m_evt_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ))
  else $error("vox_fmon: m_evt record withdrawn or changed before it was taken");

  a_m_evt_types :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_evt_valid |-> m_evt_data[31:28] >= 4'd1 && m_evt_data[31:28] <= 4'd9)
  else $error("vox_fmon: record of unknown type %h", m_evt_data);

  a_reset_values :
  assert property (@(posedge clk_sys) rst_sys && rst_sys_prev |-> !s_cfg_ready && !m_evt_valid)
  else $error("vox_fmon: during rst_sys s_cfg_ready=%0b m_evt_valid=%0b", s_cfg_ready, m_evt_valid);

  a_fault_high_in_reset :
  assert property (@(posedge clk_ref) rst_ref && rst_ref_prev |-> fault)
  else $error("vox_fmon: fault low during rst_ref");

endmodule

bind vox_fmon vox_fmon_chk u_vox_fmon_chk (.*);
