// ============================================================================
// sit_axis_in_if.sv : Input stream pins and handshake checks
// ============================================================================

interface sit_axis_in_if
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
  logic [S_DATA_W-1:0] tdata;
  logic [S_USER_W-1:0] tuser;

  // Set by the bench while the synchronized reset is released
  logic                released;

  // ==========================================================================
  // Handshake assertions
  // ==========================================================================

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !released);

  a_valid_held :
  assert property (tvalid && !tready |=> tvalid)
  else $error("s_axis: tvalid dropped before the transfer");

  a_payload_held :
  assert property (tvalid && !tready |=> $stable(tdata) && $stable(tuser))
  else $error("s_axis: payload changed before the transfer");

  a_no_x :
  assert property (tvalid |-> !$isunknown({tdata, tuser}))
  else $error("s_axis: unknown payload while tvalid");

  a_ready_known :
  assert property (!$isunknown(tready))
  else $error("s_axis: tready unknown");

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endinterface
