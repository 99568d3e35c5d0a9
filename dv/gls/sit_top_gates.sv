// ============================================================================
// sit_top_gates.sv : Netlist of the top behind the RTL ports
// ============================================================================

module sit_top
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG = SIT_CFG_SMALL
) (
    input logic clk,
    input logic rst_n,

    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    input  logic [S_DATA_W-1:0] s_axis_tdata,
    input  logic [S_USER_W-1:0] s_axis_tuser,

    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [M_DATA_W-1:0] m_axis_tdata,
    output logic [M_USER_W-1:0] m_axis_tuser,
    output logic                m_axis_tlast,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq
);

  // The netlist is built for the reduced configuration only
  if (CFG != SIT_CFG_SMALL) begin : g_wrong_config
    $error("the netlist is built for SIT_CFG_SMALL");
  end

  sit_top_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ==========================================================================
  // Synchronized release
  // ==========================================================================

  // The logic leaves reset on the second rising edge after rst_n rises, as
  // in the bench. A check at a rising edge samples the cycle before it, so
  // the first known cycle checked is the one after that edge.
  localparam int unsigned CONTROL_OUTPUTS = 5;

  logic [                1:0] sync_edges;
  logic                       released;
  logic [CONTROL_OUTPUTS-1:0] control;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_edges <= 2'd0;
    else if (sync_edges != 2'd2) sync_edges <= sync_edges + 2'd1;
  end

  assign released = (sync_edges == 2'd2);
  assign control  = {s_axis_tready, m_axis_tvalid, pready, pslverr, irq};

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  // Known in every cycle after the release
  property p_known(logic signal);
    @(posedge clk) disable iff (!rst_n) released |-> !$isunknown(
        signal
    );
  endproperty

  // Low from the assertion of rst_n to the release, as the interface gives.
  // The first edge comes after the falling edge of rst_n at the start.
  property p_low_in_reset(logic signal);
    @(posedge clk) !released |-> (signal === 1'b0);
  endproperty

  // Names of the control bits, from bit 0 up
  localparam string CONTROL_NAMES[CONTROL_OUTPUTS] = '{
      "irq", "pslverr", "pready", "m_axis_tvalid", "s_axis_tready"
  };

  for (genvar i = 0; i < CONTROL_OUTPUTS; i++) begin : g_control
    a_known :
    assert property (p_known(control[i]))
    else $error("gls: %s unknown after reset", CONTROL_NAMES[i]);

    a_low :
    assert property (p_low_in_reset(control[i]))
    else $error("gls: %s not low in reset", CONTROL_NAMES[i]);
  end

  // Qualified by their valid or access phase
  a_framing_known :
  assert property (@(posedge clk) disable iff (!rst_n || !released) m_axis_tvalid |-> !$isunknown(
      {m_axis_tlast, m_axis_tuser}
  ))
  else $error("gls: m_axis_tlast or m_axis_tuser unknown on a valid beat");

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n || !released)
      psel && penable && pready && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("gls: prdata unknown on a completed read");

  // ==========================================================================
  // Cycle counts for the log
  // ==========================================================================

  int unsigned reset_cycles;
  int unsigned checked_cycles;
  int unsigned unknown_cycles;

  initial begin
    reset_cycles   = 0;
    checked_cycles = 0;
    unknown_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n && released) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown(control)) unknown_cycles <= unknown_cycles + 1;
    end else begin
      reset_cycles <= reset_cycles + 1;
    end
  end

  final begin
    $display(
        "gate-level control outputs: %0d cycles in reset, %0d cycles after reset checked, %0d with an unknown value",
        reset_cycles, checked_cycles, unknown_cycles);
    if (checked_cycles == 0) $error("gls: no cycle after reset was checked");
  end

endmodule
