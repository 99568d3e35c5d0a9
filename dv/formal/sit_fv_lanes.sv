// ============================================================================
// sit_fv_lanes.sv : Lane rule and lowest-free-lane choice
// ============================================================================

module sit_fv_lanes
  import sit_pkg::*;
#(
    parameter int unsigned LANES   = 3,
    parameter int unsigned SPACING = kb_cadence_min(LANES)
) (
    input logic clk,
    input logic decide
);

  localparam int unsigned LANE_HOLD = KB_FRAME - 2;

  logic rst_n;

  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Lanes and the dispatch choice
  // ==========================================================================

  // A lane is free in cycle d when it was not loaded in the cycles d - 14 to
  // d. A decision in cycle d loads the lowest free lane in cycle d + 1, as
  // the dispatch unit does.
  logic [LANES-1:0][3:0] count_q;
  logic [LANES-1:0]      free;
  logic [LANES-1:0]      hot;
  logic                  load_q;
  logic [KB_LANE_W-1:0]  lane_q;
  logic                  lane_any;
  logic [KB_LANE_W-1:0]  lane_pick;

  always_comb begin
    lane_any  = 1'b0;
    lane_pick = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (free[lane]) begin
        lane_any  = 1'b1;
        lane_pick = KB_LANE_W'(lane);
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign hot[lane]  = load_q && (32'(lane_q) == lane);
    assign free[lane] = (count_q[lane] == '0) && !hot[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) count_q[lane] <= '0;
      else if (hot[lane]) count_q[lane] <= 4'(LANE_HOLD);
      else if (count_q[lane] != '0) count_q[lane] <= count_q[lane] - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      lane_q <= '0;
    end else begin
      load_q <= decide && lane_any;
      lane_q <= lane_pick;
    end
  end

  // ==========================================================================
  // Decisions at the spacing of the dispatch unit
  // ==========================================================================

  // The spacing task of the dispatch unit shows that no lane load lies in
  // the SPACING - 1 cycles before the load that a K-best decision makes
  logic [4:0] since_q;

  always_ff @(posedge clk) begin
    if (!rst_n) since_q <= '1;
    else if (load_q) since_q <= '0;
    else if (since_q != '1) since_q <= since_q + 1'b1;
  end

  always_comb begin
    if (rst_n && decide) assume (!load_q && (32'(since_q) + 2 >= SPACING));
  end

  always_ff @(posedge clk) begin
    if (rst_n && decide) a_lane_at_decision : assert (lane_any);
  end

  // A decision with every lane but one taken
  logic [3:0] taken;

  always_comb begin
    taken = '0;
    for (int lane = 0; lane < LANES; lane++) taken += 4'(!free[lane]);
  end

  always_ff @(posedge clk) begin
    if (rst_n) c_lanes_tight : cover (decide && (taken == 4'(LANES - 1)));
  end

endmodule
