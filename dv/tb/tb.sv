// ============================================================================
// tb.sv : Top-level testbench of Situla-SD
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import sit_pkg::*;
  import sit_tb_pkg::*;
  import sit_test_pkg::*;

`ifdef SIT_CFG_SMALL
  localparam sit_cfg_t CFG = SIT_CFG_SMALL;
`else
  localparam sit_cfg_t CFG = SIT_CFG_DEFAULT;
`endif

  // ==========================================================================
  // Clock and interfaces
  // ==========================================================================

  logic clk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  sit_tb_ctl_if ctl (.clk(clk));
  sit_apb_if apb (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  sit_axis_in_if s_axis (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  sit_axis_out_if m_axis (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  assign apb.released    = ctl.released;
  assign s_axis.released = ctl.released;
  assign m_axis.released = ctl.released;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  sit_top #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (ctl.rst_n),
      .s_axis_tvalid(s_axis.tvalid),
      .s_axis_tready(s_axis.tready),
      .s_axis_tdata (s_axis.tdata),
      .s_axis_tuser (s_axis.tuser),
      .m_axis_tvalid(m_axis.tvalid),
      .m_axis_tready(m_axis.tready),
      .m_axis_tdata (m_axis.tdata),
      .m_axis_tuser (m_axis.tuser),
      .m_axis_tlast (m_axis.tlast),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (apb.irq)
  );

  // ==========================================================================
  // Cycle watchdog
  // ==========================================================================

  int unsigned watchdog_limit = 2000000;
  int unsigned watchdog_count;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == watchdog_limit) begin
      $display("TEST FAILED: cycle watchdog expired after %0d cycles", watchdog_limit);
      $error("cycle watchdog");
      $finish;
    end
  end

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string   name;
    sit_test test;
    sit_env  env;
    int      errors;
    int      trace_level;

    // A falling edge on rst_n, so that flops of a random start state see
    // the asynchronous reset before the first clock edge
    ctl.rst_n = 1'b1;
    #0.1;
    ctl.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "identity_hard";
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));

    env = new(CFG, ctl, apb, s_axis, m_axis);
    if ($test$plusargs("VERBOSE")) env.sb.verbose = 1'b1;
    if ($value$plusargs("MODEL_TRACE=%d", trace_level)) sit_model_trace(trace_level);
    test = sit_make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $error("unknown test");
      $finish;
    end

    $display("test %s, %0d engines, %0d subcarriers", name, CFG.NUM_ENGINES, CFG.NUM_SUBCARRIERS);
    env.start();
    test.run();
    errors = env.finish(name);
    if (errors == 0) begin
      $display("TEST PASSED: %s", name);
    end else begin
      $display("TEST FAILED: %s, %0d errors", name, errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
