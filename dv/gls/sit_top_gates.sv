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
  // Control outputs after reset
  // ==========================================================================

  // The block leaves reset on the second rising edge after rst_n rises, as
  // the bench's release. From there every control output must be known.
  logic [1:0] sync_edges;
  int unsigned checked_cycles;
  int unsigned unknown_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_edges <= 2'd0;
    else if (sync_edges != 2'd2) sync_edges <= sync_edges + 2'd1;
  end

  initial begin
    checked_cycles = 0;
    unknown_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n && (sync_edges == 2'd2)) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown({s_axis_tready, m_axis_tvalid, pready, pslverr, irq})) begin
        unknown_cycles <= unknown_cycles + 1;
        if (unknown_cycles < 10) begin
          $error(
              "control output unknown after reset: tready %b tvalid %b pready %b pslverr %b irq %b",
              s_axis_tready, m_axis_tvalid, pready, pslverr, irq);
        end
      end
    end
  end

  final begin
    $display(
        "gate-level control outputs: %0d cycles after reset checked, %0d with an unknown value",
        checked_cycles, unknown_cycles);
    if (checked_cycles == 0) $error("no cycle after reset was checked");
  end

endmodule
