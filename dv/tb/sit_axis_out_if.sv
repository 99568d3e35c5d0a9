// ============================================================================
// sit_axis_out_if.sv : Output stream pins and handshake checks
// ============================================================================

interface sit_axis_out_if
  import sit_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // The bench classes drive and read these through a virtual interface,
  // which the lint does not follow.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  logic                tvalid;
  logic                tready;
  logic [M_DATA_W-1:0] tdata;
  logic [M_USER_W-1:0] tuser;
  logic                tlast;

  logic                released;

  // ==========================================================================
  // Handshake assertions
  // ==========================================================================

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !released);

  a_valid_held :
  assert property (tvalid && !tready |=> tvalid)
  else $error("m_axis: tvalid dropped before the transfer");

  a_payload_held :
  assert property (tvalid && !tready |=> $stable(tdata) && $stable(tuser) && $stable(tlast))
  else $error("m_axis: payload changed before the transfer");

  a_no_x :
  assert property (tvalid |-> !$isunknown({tdata, tuser, tlast}))
  else $error("m_axis: unknown payload while tvalid");

  a_valid_known :
  assert property (!$isunknown(tvalid))
  else $error("m_axis: tvalid unknown");

  a_reserved_zero :
  assert property (tvalid |-> tuser[31:30] == 2'b00)
  else $error("m_axis: reserved TUSER bits set");

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endinterface
