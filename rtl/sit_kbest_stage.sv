// ============================================================================
// sit_kbest_stage.sv : K-best level stage, frontier and turns
// ============================================================================

module sit_kbest_stage
  import sit_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input logic clk,
    input logic rst_n,

    // Only the low bits of the cycle counter place the turns
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TIME_W-1:0] cycle_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Turn constants of the next vector of a slot
    input logic              param_valid_i,
    input logic [       2:0] param_set_i,
    input logic [KB_K_W-1:0] param_k_i,
    input logic [       2:0] param_bits_i,
    input logic [   G_W-1:0] param_g_i,

    // First child of a survivor of the level above
    input logic                   entry_valid_i,
    input logic       [      2:0] entry_set_i,
    input logic       [      3:0] entry_rank_i,
    input logic       [PED_W-1:0] entry_ped_i,
    input sit_order_t             entry_order_i,

    // Record of that survivor. Its path levels at and below this one are
    // zero, and stage 0 keeps only the root's residual.
    input logic                  record_valid_i,
    input logic      [      2:0] record_set_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [      3:0] record_rank_i,
    input sit_path_t             record_path_i,
    input logic      [PED_W-1:0] record_ped_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [  Z_W-1:0] record_z_i,

    // Survivor of this level, in the cycle after its parent record is read
    output logic                  surv_valid_o,
    output logic      [      2:0] surv_set_o,
    output logic      [      3:0] surv_rank_o,
    output logic      [PED_W-1:0] surv_ped_o,
    output sit_path_t             surv_path_o
);

  // ==========================================================================
  // Widths and helpers
  // ==========================================================================

  localparam int unsigned LEVEL = LEVELS - 1 - STAGE;
  localparam int unsigned SETS = 2 * KB_SLOTS;
  localparam int unsigned ENTRIES = KB_TURNS;
  // Stage 0 has the root as its only parent
  localparam int unsigned USED = (STAGE == 0) ? 1 : ENTRIES;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = ENTRIES / GROUPS;
  localparam int unsigned DIFF_W = 32;
  localparam int unsigned SQUARE_W = 27;
  localparam int unsigned SQUARE_SHIFT = 2 * Z_FRAC - PED_FRAC;
  localparam int unsigned TOTAL_W = 2 * SQUARE_W + 1;
  localparam int unsigned PHASE_W = 7;
  localparam logic [PHASE_W-1:0] OFFSET = PHASE_W'(KB_PERIOD * STAGE);

  // A record holds the path levels above this one, the PED and the
  // residual, and a root record the residual alone
  localparam int unsigned ABOVE_W = STAGE * PT_IDX_W;
  localparam int unsigned RECORD_W = (STAGE == 0) ? Z_W : ABOVE_W + PED_W + Z_W;
  localparam int unsigned RECORDS = SETS * USED;
  localparam int unsigned ADDR_W = $clog2(RECORDS);

  typedef struct packed {
    logic       exists;
    sit_order_t order;
  } step_t;

  typedef struct packed {
    logic             valid;
    logic [1:0]       index;
    logic [PED_W-1:0] ped;
  } pick_t;

  function automatic logic [PT_IDX_W-1:0] max_index(input logic [2:0] bits);
    return PT_IDX_W'((7'd1 << bits) - 7'd1);
  endfunction

  function automatic logic [PT_W-1:0] point_of(input logic [PT_IDX_W-1:0] index,
                                               input logic [2:0] bits);
    return PT_W'({1'b0, index, 1'b0} - {2'b0, max_index(bits)});
  endfunction

  function automatic logic [PT_IDX_W-1:0] index_of(input sit_order_t order);
    return order.last_up ? order.hi : order.lo;
  endfunction

  // Next point in Schnorr-Euchner order, preferring the side opposite the last
  function automatic step_t next_point(input sit_order_t order, input logic [2:0] bits);
    logic  up_ok;
    logic  down_ok;
    step_t step;
    up_ok       = order.hi < max_index(bits);
    down_ok     = order.lo != '0;
    step.exists = up_ok || down_ok;
    step.order  = order;
    if (up_ok && (!order.last_up || !down_ok)) begin
      step.order.hi      = order.hi + 1'b1;
      step.order.last_up = 1'b1;
    end else if (down_ok) begin
      step.order.lo      = order.lo - 1'b1;
      step.order.last_up = 1'b0;
    end
    return step;
  endfunction

  function automatic logic [PED_W-1:0] ped_of(input logic signed [DIFF_W-1:0] diff,
                                              input logic [PED_W-1:0] parent);
    logic                       fits;
    logic signed [SQUARE_W-1:0] narrow;
    // Fraction bits below the PED resolution are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [ TOTAL_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    fits   = (diff[DIFF_W-1:SQUARE_W-1] == '0) || (diff[DIFF_W-1:SQUARE_W-1] == '1);
    narrow = diff[SQUARE_W-1:0];
    total  = TOTAL_W'(narrow * narrow) + TOTAL_W'({parent, SQUARE_SHIFT'(0)});
    if (!fits || (|total[TOTAL_W-1:PED_W+SQUARE_SHIFT])) return PED_MAX;
    return total[PED_W+SQUARE_SHIFT-1:SQUARE_SHIFT];
  endfunction

  // Smallest of four PEDs, the lower index on a tie, every pair compared at
  // once so that the select follows a single compare
  function automatic pick_t smallest(input logic [GROUP_SIZE-1:0] valid,
                                     input logic [GROUP_SIZE-1:0][PED_W-1:0] ped);
    logic  [GROUP_SIZE-1:0][GROUP_SIZE-1:0] beats;
    logic  [GROUP_SIZE-1:0]                 wins;
    pick_t                                  pick;
    beats = '0;
    for (int a = 0; a < GROUP_SIZE; a++) begin
      for (int b = a + 1; b < GROUP_SIZE; b++) begin
        logic lower;
        lower       = ped[b] < ped[a];
        beats[a][b] = valid[a] && (!valid[b] || !lower);
        beats[b][a] = valid[b] && (!valid[a] || lower);
      end
    end
    pick = '0;
    for (int a = 0; a < GROUP_SIZE; a++) begin
      wins[a] = valid[a];
      for (int b = 0; b < GROUP_SIZE; b++) begin
        if (b != a) wins[a] &= beats[a][b];
      end
      if (wins[a]) begin
        pick.valid = 1'b1;
        pick.index = 2'(a);
        pick.ped   = ped[a];
      end
    end
    return pick;
  endfunction

  // ==========================================================================
  // Turn constants and frontier
  // ==========================================================================

  logic [SETS-1:0][KB_K_W-1:0] k_q;
  logic [SETS-1:0][       2:0] bits_q;
  logic [SETS-1:0][   G_W-1:0] g_q;

  always_ff @(posedge clk) begin
    if (param_valid_i) begin
      k_q[param_set_i]    <= param_k_i;
      bits_q[param_set_i] <= param_bits_i;
      g_q[param_set_i]    <= param_g_i;
    end
  end

  // The first children of a slot's next vector are kept apart and copied
  // into the slot's frontier in the cycle before its turn 0. A first child
  // has its lowest and highest index equal, so one index is kept.
  logic       [KB_SLOTS-1:0][   USED-1:0]               first_valid_q;
  logic       [KB_SLOTS-1:0][   USED-1:0][   PED_W-1:0] first_ped_q;
  logic       [KB_SLOTS-1:0][   USED-1:0][PT_IDX_W-1:0] first_index_q;
  logic       [KB_SLOTS-1:0][   USED-1:0]               first_up_q;
  logic       [KB_SLOTS-1:0][   USED-1:0]               front_valid_q;
  logic       [KB_SLOTS-1:0][   USED-1:0][   PED_W-1:0] front_ped_q;
  sit_order_t [KB_SLOTS-1:0][   USED-1:0]               front_order_q;
  logic       [KB_SLOTS-1:0][ENTRIES-1:0]               front_valid;
  logic       [KB_SLOTS-1:0][ENTRIES-1:0][   PED_W-1:0] front_ped;
  sit_order_t [KB_SLOTS-1:0][ENTRIES-1:0]               front_order;

  // Entries above USED are never valid
  always_comb begin
    front_valid = '0;
    front_ped   = '0;
    front_order = '0;
    for (int slot = 0; slot < KB_SLOTS; slot++) begin
      for (int entry = 0; entry < USED; entry++) begin
        front_valid[slot][entry] = front_valid_q[slot][entry];
        front_ped[slot][entry]   = front_ped_q[slot][entry];
        front_order[slot][entry] = front_order_q[slot][entry];
      end
    end
  end

  // ==========================================================================
  // Cycle 0: slot and turn, group minima
  // ==========================================================================

  logic       [PHASE_W-1:0]                         phase;
  logic       [        1:0]                         turn_slot;
  logic       [        3:0]                         turn_index;
  logic       [        4:0]                         turn_quarter;
  logic       [        2:0]                         turn_set;
  logic                                             turn_active;
  logic                                             turn_first;

  // Turn j of the vector of frame f falls in cycle 16f + 80*STAGE + slot + 4j
  always_comb begin
    phase        = cycle_i[PHASE_W-1:0] - OFFSET;
    turn_slot    = phase[1:0];
    turn_quarter = phase[PHASE_W-1:2];
    turn_index   = turn_quarter[3:0] - {turn_slot, 2'b00};
    turn_set     = 3'((turn_quarter - 5'(turn_index)) >> 2);
    turn_active  = {1'b0, turn_index} < k_q[turn_set];
    turn_first   = turn_index == '0;
  end

  pick_t [GROUPS-1:0] group_d;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_d[group] = smallest(
        front_valid[turn_slot][group*GROUP_SIZE+:GROUP_SIZE],
        front_ped[turn_slot][group*GROUP_SIZE+:GROUP_SIZE]
      );
    end
  end

  logic               c1_active;
  logic  [       2:0] c1_set;
  logic  [       3:0] c1_turn;
  pick_t [GROUPS-1:0] c1_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c1_active <= 1'b0;
    else c1_active <= turn_active;
  end

  always_ff @(posedge clk) begin
    c1_set   <= turn_set;
    c1_turn  <= turn_index;
    c1_group <= group_d;
  end

  // ==========================================================================
  // Cycle 1: winner, next child, record read
  // ==========================================================================

  logic       [GROUP_SIZE-1:0]            group_valid;
  logic       [GROUP_SIZE-1:0][PED_W-1:0] group_ped;
  pick_t                                  final_pick;
  logic       [           3:0]            winner;
  logic                                   choose;
  sit_order_t                             winner_order;
  step_t                                  next_step;
  logic       [           2:0]            c1_bits;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_valid[group] = c1_group[group].valid;
      group_ped[group]   = c1_group[group].ped;
    end
    final_pick   = smallest(group_valid, group_ped);
    winner       = {final_pick.index, c1_group[final_pick.index].index};
    choose       = c1_active && final_pick.valid;
    c1_bits      = bits_q[c1_set];
    winner_order = front_order[c1_set[1:0]][winner];
    next_step    = next_point(winner_order, c1_bits);
  end

  logic                rd_en;
  logic [  ADDR_W-1:0] rd_addr;
  logic [  ADDR_W-1:0] wr_addr;
  logic [RECORD_W-1:0] wr_data;
  logic [RECORD_W-1:0] rd_data;
  sit_path_t           parent_path;
  logic [   PED_W-1:0] parent_ped;
  logic [     Z_W-1:0] parent_z;

  assign rd_en = choose;

  if (STAGE == 0) begin : g_root_record
    assign rd_addr     = c1_set;
    assign wr_addr     = record_set_i;
    assign wr_data     = record_z_i;
    assign parent_path = '0;
    assign parent_ped  = '0;
    assign parent_z    = rd_data;
  end else begin : g_record
    assign rd_addr    = {c1_set, winner};
    assign wr_addr    = {record_set_i, record_rank_i};
    assign wr_data    = {record_path_i[LEVELS-1-:STAGE], record_ped_i, record_z_i};
    assign parent_ped = rd_data[Z_W+:PED_W];
    assign parent_z   = rd_data[Z_W-1:0];

    always_comb begin
      parent_path                   = '0;
      parent_path[LEVELS-1-:STAGE] = rd_data[RECORD_W-1-:ABOVE_W];
    end
  end

  sit_ram_1r1w #(
      .DEPTH(RECORDS),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (record_valid_i),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  typedef struct packed {
    logic [2:0]          set;
    logic [3:0]          entry;
    logic [3:0]          turn;
    logic [PT_IDX_W-1:0] index;
    logic [PED_W-1:0]    ped;
    step_t               next;
    logic [PT_W-1:0]     point;
    logic [G_W-1:0]      g;
  } turn2_t;

  logic   c2_choose;
  turn2_t c2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c2_choose <= 1'b0;
    else c2_choose <= choose;
  end

  always_ff @(posedge clk) begin
    c2.set   <= c1_set;
    c2.entry <= winner;
    c2.turn  <= c1_turn;
    c2.index <= index_of(winner_order);
    c2.ped   <= final_pick.ped;
    c2.next  <= next_step;
    c2.point <= point_of(index_of(next_step.order), c1_bits);
    c2.g     <= g_q[c1_set];
  end

  // ==========================================================================
  // Cycle 2: increment of the next child, survivor out
  // ==========================================================================

  logic signed [DIFF_W-1:0] next_diff;
  sit_path_t                surv_path_d;

  always_comb begin
    next_diff = DIFF_W'($signed(parent_z)) - DIFF_W'($signed({1'b0, c2.g}) * $signed(c2.point));
    surv_path_d = parent_path;
    surv_path_d[LEVEL] = c2.index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) surv_valid_o <= 1'b0;
    else surv_valid_o <= c2_choose;
  end

  always_ff @(posedge clk) begin
    surv_set_o  <= c2.set;
    surv_rank_o <= c2.turn;
    surv_ped_o  <= c2.ped;
    surv_path_o <= surv_path_d;
  end

  typedef struct packed {
    logic [2:0]        set;
    logic [3:0]        entry;
    step_t             next;
    logic [DIFF_W-1:0] diff;
    logic [PED_W-1:0]  parent_ped;
  } turn3_t;

  logic   c3_choose;
  turn3_t c3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c3_choose <= 1'b0;
    else c3_choose <= c2_choose;
  end

  always_ff @(posedge clk) begin
    c3.set        <= c2.set;
    c3.entry      <= c2.entry;
    c3.next       <= c2.next;
    c3.diff       <= next_diff;
    c3.parent_ped <= parent_ped;
  end

  // ==========================================================================
  // Cycle 3: PED of the next child, frontier writes
  // ==========================================================================

  logic [        PED_W-1:0] next_ped;
  logic [              5:0] copy_phase;
  logic [              3:0] copy_index;
  logic [     KB_SLOTS-1:0] copy_q;

  assign next_ped = ped_of(c3.diff, c3.parent_ped);

  // Copy of a slot's first children, decoded two cycles ahead of its turn 0
  // so that the wide copy is enabled from a register
  always_comb begin
    copy_phase = cycle_i[5:0] - OFFSET[5:0] + 6'd2;
    copy_index = copy_phase[5:2] - {copy_phase[1:0], 2'b00};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_q <= '0;
    else copy_q <= (copy_index == '0) ? KB_SLOTS'(1) << copy_phase[1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= '0;
      front_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < KB_SLOTS; slot++) begin
        for (int entry = 0; entry < USED; entry++) begin
          if (copy_q[slot]) first_valid_q[slot][entry] <= 1'b0;
          if (entry_valid_i && entry_set_i[1:0] == 2'(slot) && entry_rank_i == 4'(entry)) begin
            first_valid_q[slot][entry] <= 1'b1;
          end
          if (copy_q[slot]) begin
            front_valid_q[slot][entry] <= first_valid_q[slot][entry];
          end else if (c3_choose && c3.set[1:0] == 2'(slot) && c3.entry == 4'(entry)) begin
            front_valid_q[slot][entry] <= c3.next.exists;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < KB_SLOTS; slot++) begin
      for (int entry = 0; entry < USED; entry++) begin
        if (entry_valid_i && entry_set_i[1:0] == 2'(slot) && entry_rank_i == 4'(entry)) begin
          first_ped_q[slot][entry]   <= entry_ped_i;
          first_index_q[slot][entry] <= entry_order_i.hi;
          first_up_q[slot][entry]    <= entry_order_i.last_up;
        end
        if (copy_q[slot]) begin
          front_ped_q[slot][entry]           <= first_ped_q[slot][entry];
          front_order_q[slot][entry].hi      <= first_index_q[slot][entry];
          front_order_q[slot][entry].lo      <= first_index_q[slot][entry];
          front_order_q[slot][entry].last_up <= first_up_q[slot][entry];
        end else if (c3_choose && c3.set[1:0] == 2'(slot) && c3.entry == 4'(entry)) begin
          front_ped_q[slot][entry]   <= next_ped;
          front_order_q[slot][entry] <= c3.next.order;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Constants and copies follow the schedule alone, also in the first
  // cycles after a reset, when the cycle counter may have restarted and the
  // registers of the pipeline still follow the old count
  logic [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= '0;
    else if (settle_q != 2'd3) settle_q <= settle_q + 1'b1;
  end

  logic [KB_SLOTS-1:0][ENTRIES-1:0] first_valid;
  logic [2:0] c2_set_seen;

  always_comb begin
    first_valid = '0;
    for (int slot = 0; slot < KB_SLOTS; slot++) begin
      first_valid[slot][USED-1:0] = first_valid_q[slot];
    end
  end

  logic [2:0] c3_set_seen;

  assign c2_set_seen = c2.set;
  assign c3_set_seen = c3.set;

  // A slot's set in turn is never written from above or given new constants
  a_entry_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid_i |-> entry_set_i != turn_set && entry_set_i != c1_set &&
                   entry_set_i != c2_set_seen && entry_set_i != c3_set_seen);
  a_entry_not_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid_i |-> !copy_q[entry_set_i[1:0]]);
  a_entry_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid_i |-> entry_order_i.hi == entry_order_i.lo);
  a_copy_before_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   copy_q != '0 && settle_q == 2'd3 |=>
                   turn_first && $past(copy_q) == KB_SLOTS'(1) << turn_slot);
  a_param_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   param_valid_i && settle_q == 2'd3 |->
                   param_set_i != turn_set && param_set_i != c1_set &&
                   param_set_i != c2_set_seen);
  a_record_idle :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid_i |-> record_set_i != c1_set);
  a_entry_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid_i |-> !first_valid[entry_set_i[1:0]][entry_rank_i]);
  a_turn_in_k :
  assert property (@(posedge clk) disable iff (!rst_n) choose |-> {1'b0, c1_turn} < k_q[c1_set]);
  a_winner_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choose |-> front_valid[c1_set[1:0]][winner]);
  a_index_on_axis :
  assert property (@(posedge clk) disable iff (!rst_n) choose |-> winner_order.hi <= max_index(
      c1_bits
  ) && winner_order.lo <= winner_order.hi);
`endif

endmodule
