// ============================================================================
// sit_tse_ctrl.sv : Search engine context control and node choice
// ============================================================================

module sit_tse_ctrl
  import sit_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4
) (
    input logic clk,
    input logic rst_n,

    // Context load
    input logic [CONTEXTS-1:0]              load_hit_i,
    input logic [ LEVEL_W-1:0]              load_levels_i,
    input logic [CONTEXTS-1:0][LEVEL_W-1:0] levels_i,

    // Search problem of every context
    input logic [CONTEXTS-1:0]            soft_i,
    input logic [CONTEXTS-1:0][CAP_W-1:0] cap_i,
    input logic [CONTEXTS-1:0]            cap_en_i,

    // Stop pulses
    input logic [CONTEXTS-1:0] stop_deadline_i,
    input logic [CONTEXTS-1:0] stop_budget_i,

    // Slot context of stage 1
    input logic [1:0] slot_ctx_i,

    // Pass results of stage 4
    input logic                           exp_valid_i,
    input logic             [        1:0] exp_ctx_i,
    input logic             [LEVEL_W-1:0] exp_level_i,
    input logic                           exp_from_buffer_i,
    input logic             [ LEVELS-1:0] prune_i,
    input logic                           sibling_keep_i,
    input logic                           second_keep_i,
    input logic                           forward_keep_i,
    input logic                           accept_i,
    input logic             [  PED_W-1:0] leaf_ped_i,
    input sit_path_t                      leaf_path_i,
    input sit_path_labels_t               leaf_labels_i,

    // Threshold round
    input logic              round_valid_i,
    input logic [       1:0] round_ctx_i,
    input logic [LEVELS-1:0] round_prune_i,

    // Last result beat sent
    input logic       release_valid_i,
    input logic [1:0] release_ctx_i,

    // Context state
    output logic             [CONTEXTS-1:0]             busy_o,
    output logic             [CONTEXTS-1:0]             ended_o,
    output logic             [CONTEXTS-1:0]             leaf_o,
    output logic             [CONTEXTS-1:0]             deadline_o,
    output logic             [CONTEXTS-1:0]             budget_o,
    output logic             [CONTEXTS-1:0]             deadline_stop_o,
    output logic             [CONTEXTS-1:0]             budget_stop_o,
    output logic             [CONTEXTS-1:0]             phase_two_o,
    output logic             [CONTEXTS-1:0][ PED_W-1:0] radius_o,
    output sit_path_t        [CONTEXTS-1:0]             best_o,
    output sit_path_labels_t [CONTEXTS-1:0]             ml_labels_o,
    output logic             [CONTEXTS-1:0][PASS_W-1:0] passes_o,
    output logic             [CONTEXTS-1:0]             forward_valid_o,
    output logic             [CONTEXTS-1:0][LEVELS-1:0] buffer_valid_o,

    // Node choice of every context, registered
    output logic [LEVELS-1:0][CONTEXTS-1:0] entry_choice_o,
    output logic [LEVELS-1:0][CONTEXTS-1:0] root_choice_o,

    // Stage 1 of the slot context
    output logic               issue_o,
    output logic               restart_o,
    output logic               from_buffer_o,
    output logic [LEVEL_W-1:0] select_level_o,
    output logic [   LEVELS:0] select_onehot_o
);

  localparam int unsigned INDEX_W = $clog2(LEVELS);

  // ==========================================================================
  // Context state
  // ==========================================================================

  logic             [CONTEXTS-1:0]              busy_q;
  logic             [CONTEXTS-1:0]              ended_q;
  logic             [CONTEXTS-1:0]              leaf_q;
  logic             [CONTEXTS-1:0]              deadline_q;
  logic             [CONTEXTS-1:0]              budget_q;
  logic             [CONTEXTS-1:0]              deadline_stop_q;
  logic             [CONTEXTS-1:0]              budget_stop_q;
  logic             [CONTEXTS-1:0]              phase_two_q;
  logic             [CONTEXTS-1:0][  PED_W-1:0] radius_q;
  sit_path_t        [CONTEXTS-1:0]              best_q;
  sit_path_labels_t [CONTEXTS-1:0]              ml_labels_q;
  logic             [CONTEXTS-1:0][ PASS_W-1:0] passes_q;
  logic             [CONTEXTS-1:0]              forward_valid_q;
  logic             [CONTEXTS-1:0][LEVEL_W-1:0] forward_level_q;
  logic             [CONTEXTS-1:0][ LEVELS-1:0] buffer_valid_q;

  // Node of the next pass of every context, formed from the state after the
  // edge that writes it, so that stage 1 starts from a one-hot level
  logic             [CONTEXTS-1:0]              has_node_q;
  logic             [CONTEXTS-1:0][LEVEL_W-1:0] node_level_q;
  logic             [CONTEXTS-1:0][   LEVELS:0] node_onehot_q;
  logic             [CONTEXTS-1:0][ LEVELS-1:0] entry_choice_q;
  logic             [CONTEXTS-1:0][ LEVELS-1:0] root_choice_q;

  assign busy_o          = busy_q;
  assign ended_o         = ended_q;
  assign leaf_o          = leaf_q;
  assign deadline_o      = deadline_q;
  assign budget_o        = budget_q;
  assign deadline_stop_o = deadline_stop_q;
  assign budget_stop_o   = budget_stop_q;
  assign phase_two_o     = phase_two_q;
  assign radius_o        = radius_q;
  assign best_o          = best_q;
  assign ml_labels_o     = ml_labels_q;
  assign passes_o        = passes_q;
  assign forward_valid_o = forward_valid_q;
  assign buffer_valid_o  = buffer_valid_q;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        entry_choice_o[level][c] = entry_choice_q[c][level];
        root_choice_o[level][c]  = root_choice_q[c][level];
      end
    end
  end

  // ==========================================================================
  // Stage 1: pass issue
  // ==========================================================================

  logic              slot_active;
  logic              has_node;
  logic              first_phase;
  logic              has_work;
  logic              cap_reached;
  logic              stop_now;
  logic              issue;
  logic              restart;
  logic              finish;
  logic [PASS_W-1:0] passes_next;

  always_comb begin
    slot_active = busy_q[slot_ctx_i] && !ended_q[slot_ctx_i];
    has_node = has_node_q[slot_ctx_i];
    first_phase = soft_i[slot_ctx_i] && !phase_two_q[slot_ctx_i];
    has_work = has_node || first_phase;
    cap_reached = cap_en_i[slot_ctx_i] && (passes_q[slot_ctx_i] >= PASS_W'(cap_i[slot_ctx_i]));
    stop_now    = deadline_q[slot_ctx_i] ||
        (leaf_q[slot_ctx_i] && (budget_q[slot_ctx_i] || cap_reached));
    issue = slot_active && has_work && !stop_now;
    restart = issue && !has_node;
    finish = slot_active && !issue;
    passes_next = (&passes_q[slot_ctx_i]) ? passes_q[slot_ctx_i] : passes_q[slot_ctx_i] + 1'b1;
  end

  // The node source ignores the mode, because a context without a node
  // issues only in the first phase of a soft search.
  assign issue_o         = issue;
  assign restart_o       = restart;
  assign from_buffer_o   = !forward_valid_q[slot_ctx_i] && has_node;
  assign select_level_o  = node_level_q[slot_ctx_i];
  assign select_onehot_o = node_onehot_q[slot_ctx_i];

  // ==========================================================================
  // Next node state
  // ==========================================================================

  logic [CONTEXTS-1:0][ LEVELS-1:0] buffer_valid_d;
  logic [CONTEXTS-1:0]              forward_valid_d;
  logic [CONTEXTS-1:0][LEVEL_W-1:0] forward_level_d;
  logic [CONTEXTS-1:0][LEVEL_W-1:0] levels_d;
  logic [ LEVEL_W-1:0]              child_level;

  assign child_level = exp_level_i - LEVEL_W'(1);

  // A round that prunes an entry at the edge that a pass writes it leaves
  // the pass result
  always_comb begin
    buffer_valid_d  = buffer_valid_q;
    forward_valid_d = forward_valid_q;
    forward_level_d = forward_level_q;
    levels_d        = levels_i;

    if (round_valid_i) begin
      buffer_valid_d[round_ctx_i] = buffer_valid_q[round_ctx_i] & ~round_prune_i;
    end

    if (exp_valid_i) begin
      buffer_valid_d[exp_ctx_i] = buffer_valid_d[exp_ctx_i] & ~prune_i;
      if (exp_from_buffer_i) buffer_valid_d[exp_ctx_i][INDEX_W'(exp_level_i)] = sibling_keep_i;
      if (exp_level_i != '0) buffer_valid_d[exp_ctx_i][INDEX_W'(child_level)] = second_keep_i;
      forward_valid_d[exp_ctx_i] = forward_keep_i;
      if (exp_level_i != '0) forward_level_d[exp_ctx_i] = child_level;
    end

    for (int c = 0; c < CONTEXTS; c++) begin
      if (load_hit_i[c]) begin
        buffer_valid_d[c]  = '0;
        forward_valid_d[c] = 1'b1;
        forward_level_d[c] = load_levels_i;
        levels_d[c]        = load_levels_i;
      end
    end
  end

  // Forwarded node first, then the lowest valid entry, then the root. Each
  // one-hot comes from its own source and the binary level is encoded
  // beside it, so that no decoder follows the priority.
  logic [CONTEXTS-1:0][ LEVELS-1:0] lowest_d;
  logic [CONTEXTS-1:0][INDEX_W-1:0] lowest_index_d;
  logic [CONTEXTS-1:0]              has_entry_d;
  logic [CONTEXTS-1:0]              has_node_d;
  logic [CONTEXTS-1:0][   LEVELS:0] forward_onehot_d;
  logic [CONTEXTS-1:0][   LEVELS:0] top_onehot_d;
  logic [CONTEXTS-1:0][LEVEL_W-1:0] node_level_d;
  logic [CONTEXTS-1:0][   LEVELS:0] node_onehot_d;
  logic [CONTEXTS-1:0][ LEVELS-1:0] entry_choice_d;
  logic [CONTEXTS-1:0][ LEVELS-1:0] root_choice_d;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      lowest_index_d[c] = '0;
      for (int level = 0; level < LEVELS; level++) begin
        lowest_d[c][level] = buffer_valid_d[c][level] &&
            ((buffer_valid_d[c] & LEVELS'((1 << level) - 1)) == '0);
        if (lowest_d[c][level]) lowest_index_d[c] |= INDEX_W'(level);
      end
      has_entry_d[c]      = |buffer_valid_d[c];
      has_node_d[c]       = forward_valid_d[c] || has_entry_d[c];
      forward_onehot_d[c] = (LEVELS + 1)'(1) << forward_level_d[c];
      top_onehot_d[c]     = (LEVELS + 1)'(1) << levels_d[c];
      if (forward_valid_d[c]) begin
        node_level_d[c]  = forward_level_d[c];
        node_onehot_d[c] = forward_onehot_d[c];
      end else if (has_entry_d[c]) begin
        node_level_d[c]  = LEVEL_W'(lowest_index_d[c]);
        node_onehot_d[c] = {1'b0, lowest_d[c]};
      end else begin
        node_level_d[c]  = levels_d[c];
        node_onehot_d[c] = top_onehot_d[c];
      end
      entry_choice_d[c] = forward_valid_d[c] ? '0 : lowest_d[c];
      root_choice_d[c]  = has_node_d[c] ? '0 : LEVELS'(top_onehot_d[c] >> 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= '0;
      forward_level_q <= '0;
      buffer_valid_q  <= '0;
      has_node_q      <= '0;
      node_level_q    <= '0;
      node_onehot_q   <= '0;
      entry_choice_q  <= '0;
      root_choice_q   <= '0;
    end else begin
      forward_valid_q <= forward_valid_d;
      forward_level_q <= forward_level_d;
      buffer_valid_q  <= buffer_valid_d;
      has_node_q      <= has_node_d;
      node_level_q    <= node_level_d;
      node_onehot_q   <= node_onehot_d;
      entry_choice_q  <= entry_choice_d;
      root_choice_q   <= root_choice_d;
    end
  end

  // ==========================================================================
  // Flags, leaf and pass count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= '0;
      ended_q         <= '0;
      leaf_q          <= '0;
      deadline_q      <= '0;
      budget_q        <= '0;
      deadline_stop_q <= '0;
      budget_stop_q   <= '0;
      phase_two_q     <= '0;
      radius_q        <= '0;
      best_q          <= '0;
      ml_labels_q     <= '0;
      passes_q        <= '0;
    end else begin
      // Stop pulses
      for (int c = 0; c < CONTEXTS; c++) begin
        if (busy_q[c] && !ended_q[c]) begin
          deadline_q[c] <= deadline_q[c] || stop_deadline_i[c];
          budget_q[c]   <= budget_q[c] || stop_budget_i[c];
        end
      end

      // Pass issue and end of search
      if (issue) passes_q[slot_ctx_i] <= passes_next;
      if (restart) phase_two_q[slot_ctx_i] <= 1'b1;
      if (finish) begin
        ended_q[slot_ctx_i]         <= 1'b1;
        deadline_stop_q[slot_ctx_i] <= has_work && deadline_q[slot_ctx_i];
        budget_stop_q[slot_ctx_i]   <= has_work && !deadline_q[slot_ctx_i];
      end

      // Leaf rule
      if (exp_valid_i && accept_i) begin
        leaf_q[exp_ctx_i]      <= 1'b1;
        radius_q[exp_ctx_i]    <= leaf_ped_i;
        best_q[exp_ctx_i]      <= leaf_path_i;
        ml_labels_q[exp_ctx_i] <= leaf_labels_i;
      end

      // Result sent
      if (release_valid_i) busy_q[release_ctx_i] <= 1'b0;

      // Load
      for (int c = 0; c < CONTEXTS; c++) begin
        if (load_hit_i[c]) begin
          busy_q[c]          <= 1'b1;
          ended_q[c]         <= 1'b0;
          leaf_q[c]          <= 1'b0;
          deadline_q[c]      <= 1'b0;
          budget_q[c]        <= 1'b0;
          deadline_stop_q[c] <= 1'b0;
          budget_stop_q[c]   <= 1'b0;
          phase_two_q[c]     <= 1'b0;
          radius_q[c]        <= PED_MAX;
          best_q[c]          <= '0;
          ml_labels_q[c]     <= '0;
          passes_q[c]        <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_check
    a_choice_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        entry_choice_q[c] | root_choice_q[c]
    ));
    a_choice_matches_state :
    assert property (@(posedge clk) disable iff (!rst_n)
                     has_node_q[c] == (forward_valid_q[c] || (buffer_valid_q[c] != '0)));
    a_level_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n)
                     busy_q[c] |-> node_onehot_q[c] == ((LEVELS + 1)'(1) << node_level_q[c]));
    a_round_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
                     round_valid_i && exp_valid_i |-> round_ctx_i == exp_ctx_i);
  end
`endif

endmodule
