// ============================================================================
// sit_tb_pkg.sv : Testbench classes and reference model imports
// ============================================================================

package sit_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  // Class members are set and read through handles, which the lint does not
  // follow, and the bench mixes int arithmetic with port widths on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off SIDEEFFECT */
  // Include files hold several classes each
  /* verilator lint_off DECLFILENAME */

  import sit_pkg::*;


  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function void sit_model_init(
    input int num_engines,
    input int num_subcarriers,
    input int queue_depth,
    input int rob_depth,
    input int rob_slack
  );
  import "DPI-C" function void sit_model_set_lanes(input int num_lanes);
  import "DPI-C" function void sit_model_reset();
  import "DPI-C" function int sit_model_apb_write(
    input int cycle,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int sit_model_apb_read(
    input  int cycle,
    input  int addr,
    output int data
  );
  import "DPI-C" function int sit_model_apb_response(
    input  int cycle,
    output int slverr
  );
  import "DPI-C" function void sit_model_in_beat(
    input int cycle,
    input bit [S_DATA_W-1:0] tdata,
    input int tuser
  );
  import "DPI-C" function int sit_model_admit_cycle_ok(
    input int cycle,
    input int tuser
  );
  import "DPI-C" function void sit_model_out_cycle(
    input int cycle,
    input int tvalid,
    input int tready
  );
  import "DPI-C" function int sit_model_out_pop(
    output bit [M_DATA_W-1:0] tdata,
    output int tuser,
    output int tlast,
    output int t_show
  );
  import "DPI-C" function int sit_model_pending();
  import "DPI-C" function void sit_model_stats(
    output int vectors,
    output int ml_checked,
    output int passes_total
  );
  import "DPI-C" function int sit_model_ml_mismatches();
  import "DPI-C" function int sit_model_assumed();
  import "DPI-C" function string sit_model_limits();
  import "DPI-C" function string sit_model_note();
  import "DPI-C" function int sit_model_counter(input int index);
  import "DPI-C" function void sit_model_trace(input int level);

  // ==========================================================================
  // Classes
  // ==========================================================================

  `include "sit_tb_regs.svh"
  `include "sit_tb_items.svh"
  `include "sit_tb_drivers.svh"
  `include "sit_tb_coverage.svh"
  `include "sit_tb_scoreboard.svh"
  `include "sit_tb_monitor.svh"
  `include "sit_tb_env.svh"

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on SIDEEFFECT */
  /* verilator lint_on DECLFILENAME */

endpackage
