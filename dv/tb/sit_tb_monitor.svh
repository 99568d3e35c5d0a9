// ============================================================================
// sit_tb_monitor.svh : Port monitor, one sample per clock edge
// ============================================================================

// Samples every port at the rising edge and hands the cycle to the
// scoreboard, which calls the model in a fixed order within the cycle.
class sit_monitor;
  virtual sit_tb_ctl_if   ctl;
  virtual sit_apb_if      apb;
  virtual sit_axis_in_if  src;
  virtual sit_axis_out_if snk;
  sit_scoreboard          sb;
  int unsigned            power_on_edges;

  function new(virtual sit_tb_ctl_if ctl_vif, virtual sit_apb_if apb_vif,
               virtual sit_axis_in_if in_vif, virtual sit_axis_out_if out_vif,
               sit_scoreboard scoreboard);
    ctl = ctl_vif;
    apb = apb_vif;
    src = in_vif;
    snk = out_vif;
    sb  = scoreboard;
  endfunction

  task run();
    forever begin
      @(posedge ctl.clk);
      if (!ctl.rst_n || !ctl.released) begin
        // From a random start state a flop whose reset input never saw a
        // falling edge is cleared only at the first clock edge, so the
        // power-on check starts one edge later.
        if (power_on_edges != 0) check_reset_outputs();
        power_on_edges++;
        sb.on_reset_cycle();
      end else if (ctl.live()) begin
        sb.sample(ctl.cycle);
      end
    end
  endtask

  function void check_reset_outputs();
    if (src.tready !== 1'b0) sb.fail("s_axis_tready not low in reset");
    if (snk.tvalid !== 1'b0) sb.fail("m_axis_tvalid not low in reset");
    if (apb.pready !== 1'b0) sb.fail("pready not low in reset");
    if (apb.pslverr !== 1'b0) sb.fail("pslverr not low in reset");
    if (apb.irq !== 1'b0) sb.fail("irq not low in reset");
  endfunction
endclass
