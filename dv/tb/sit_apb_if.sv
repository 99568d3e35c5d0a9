// ============================================================================
// sit_apb_if.sv : APB4 pins and protocol checks
// ============================================================================

interface sit_apb_if
  import sit_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // The bench classes drive and read these through a virtual interface,
  // which the lint does not follow.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  logic                  released;

  // ==========================================================================
  // Protocol assertions
  // ==========================================================================

  property p_setup_then_access;
    @(posedge clk) disable iff (!rst_n || !released) psel && !penable |=> psel && penable;
  endproperty

  property p_held_while_waiting;
    @(posedge clk) disable iff (!rst_n || !released)
      psel && penable && !pready |=>
        psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    );
  endproperty

  property p_ready_known;
    @(posedge clk) disable iff (!rst_n || !released) psel && penable |-> !$isunknown(
        {pready, pslverr}
    );
  endproperty

  property p_read_data_known;
    @(posedge clk) disable iff (!rst_n || !released)
      psel && penable && pready && !pwrite |-> !$isunknown(
        prdata
    );
  endproperty

  a_setup_then_access :
  assert property (p_setup_then_access)
  else $error("apb: setup phase not followed by the access phase");

  a_held_while_waiting :
  assert property (p_held_while_waiting)
  else $error("apb: request changed while waiting");

  a_ready_known :
  assert property (p_ready_known)
  else $error("apb: pready or pslverr unknown");

  a_read_data_known :
  assert property (p_read_data_known)
  else $error("apb: read data unknown");

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endinterface
