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

  property p_valid_held;
    @(posedge clk) disable iff (!rst_n || !released) tvalid && !tready |=> tvalid;
  endproperty

  property p_payload_held;
    @(posedge clk) disable iff (!rst_n || !released) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tuser
    ) && $stable(
        tlast
    );
  endproperty

  property p_no_x;
    @(posedge clk) disable iff (!rst_n || !released) tvalid |-> !$isunknown(
        {tdata, tuser, tlast}
    );
  endproperty

  property p_valid_known;
    @(posedge clk) disable iff (!rst_n || !released) !$isunknown(
        tvalid
    );
  endproperty

  property p_reserved_zero;
    @(posedge clk) disable iff (!rst_n || !released) tvalid |-> tuser[31:30] == 2'b00;
  endproperty

  a_valid_held :
  assert property (p_valid_held)
  else $error("m_axis: tvalid dropped before the transfer");

  a_payload_held :
  assert property (p_payload_held)
  else $error("m_axis: payload changed before the transfer");

  a_no_x :
  assert property (p_no_x)
  else $error("m_axis: unknown payload while tvalid");

  a_valid_known :
  assert property (p_valid_known)
  else $error("m_axis: tvalid unknown");

  a_reserved_zero :
  assert property (p_reserved_zero)
  else $error("m_axis: reserved TUSER bits set");

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endinterface
