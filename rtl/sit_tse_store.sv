// ============================================================================
// sit_tse_store.sv : Buffer entry and vectors of one tree level
// ============================================================================

module sit_tse_store
  import sit_pkg::*;
#(
    parameter int unsigned LEVEL    = 1,
    parameter int unsigned CONTEXTS = 4
) (
    input logic clk,
    input logic rst_n,

    // Only the phase of the cycle counter selects the context
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TIME_W-1:0] cycle_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Node choice of every context: this level's entry, or the root vector
    // kept in this level's parent store
    input logic [CONTEXTS-1:0] entry_choice_i,
    input logic [CONTEXTS-1:0] root_choice_i,

    // Pass results of stage 4. The store keeps only the path above its level
    // and the vector levels that a later pass reads, so the other bits of
    // these ports stay open.
    input logic                         write_valid_i,
    input logic             [      1:0] write_ctx_i,
    input logic                         sibling_write_i,
    input logic                         second_write_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input sit_tse_node_t                sibling_i,
    input sit_tse_node_t                second_i,
    input logic                         ordered_i,
    input logic             [PED_W-1:0] parent_ped_i,
    input sit_path_t                    sibling_path_i,
    input sit_path_labels_t             sibling_labels_i,
    input sit_path_t                    second_path_i,
    input sit_path_labels_t             second_labels_i,
    input sit_resid_t                   parent_z_i,
    input sit_center_t                  parent_c_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Key of every context, for stage 4 and the threshold rounds
    output logic [CONTEXTS-1:0][PED_W-1:0] key_o,

    // Stage 1 read of the slot context, zero unless chosen
    output logic             [PED_W-1:0] read_ped_o,
    output logic             [PED_W-1:0] read_parent_ped_o,
    output logic                         read_ordered_o,
    output sit_path_t                    read_path_o,
    output sit_path_labels_t             read_labels_o,
    output sit_order_t                   read_order_o,
    output sit_resid_t                   read_own_z_o,
    output sit_center_t                  read_own_c_o,
    output sit_resid_t                   read_parent_z_o,
    output sit_center_t                  read_parent_c_o
);

  // ==========================================================================
  // Entry of every context
  // ==========================================================================

  // The path indices and labels below the level are always zero, so only
  // the levels from this one up are held.
  sit_order_t [CONTEXTS-1:0]                                   order_q;
  logic       [CONTEXTS-1:0]                                   ordered_q;
  logic       [CONTEXTS-1:0][     PED_W-1:0]                   ped_q;
  logic       [CONTEXTS-1:0][     PED_W-1:0]                   parent_ped_q;
  logic       [CONTEXTS-1:0][LEVELS-1:LEVEL][    PT_IDX_W-1:0] path_q;
  logic       [CONTEXTS-1:0][LEVELS-1:LEVEL][MAX_PAM_BITS-1:0] labels_q;

  logic                                                        sibling_write;
  logic                                                        second_write;

  assign sibling_write = write_valid_i && sibling_write_i;
  assign second_write  = write_valid_i && second_write_i;

  always_ff @(posedge clk) begin
    if (second_write) begin
      order_q[write_ctx_i]      <= second_i.order;
      ordered_q[write_ctx_i]    <= ordered_i;
      ped_q[write_ctx_i]        <= second_i.ped;
      parent_ped_q[write_ctx_i] <= parent_ped_i;
      path_q[write_ctx_i]       <= second_path_i[LEVELS-1:LEVEL];
      labels_q[write_ctx_i]     <= second_labels_i[LEVELS-1:LEVEL];
    end else if (sibling_write) begin
      order_q[write_ctx_i]  <= sibling_i.order;
      ped_q[write_ctx_i]    <= sibling_i.ped;
      path_q[write_ctx_i]   <= sibling_path_i[LEVELS-1:LEVEL];
      labels_q[write_ctx_i] <= sibling_labels_i[LEVELS-1:LEVEL];
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) key_o[c] = ordered_q[c] ? ped_q[c] : parent_ped_q[c];
  end

  // ==========================================================================
  // Vectors of every context
  // ==========================================================================

  // The entry keeps the parent's residuals up to this level and the centers
  // and its own vector below it, which is all a later pass reads.
  logic [CONTEXTS-1:0][LEVEL:0][Z_W-1:0] parent_z_q;

  always_ff @(posedge clk) begin
    if (second_write) parent_z_q[write_ctx_i] <= parent_z_i[LEVEL:0];
  end

  // ==========================================================================
  // Stage 1 read
  // ==========================================================================

  // A copy of the slot phase per level, so that no single net carries the
  // whole read. The keep attribute stops synthesis from merging the copies.
  (* keep *)logic [1:0] store_phase_q;
  logic       entry_read;
  logic       root_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_phase_q <= '0;
    else store_phase_q <= cycle_i[1:0] + 2'd1;
  end

  assign entry_read = entry_choice_i[store_phase_q];
  assign root_read  = root_choice_i[store_phase_q];

  always_comb begin
    read_ped_o        = entry_read ? ped_q[store_phase_q] : '0;
    read_parent_ped_o = entry_read ? parent_ped_q[store_phase_q] : '0;
    read_order_o      = entry_read ? order_q[store_phase_q] : '0;
    read_ordered_o    = entry_read && ordered_q[store_phase_q];
    read_path_o       = '0;
    read_labels_o     = '0;
    if (entry_read) begin
      for (int level = LEVEL; level < LEVELS; level++) begin
        read_path_o[level]   = path_q[store_phase_q][level];
        read_labels_o[level] = labels_q[store_phase_q][level];
      end
    end
  end

  if (LEVEL > 0) begin : g_lower
    logic        [CONTEXTS-1:0][LEVEL-1:0][CTR_W-1:0] parent_c_q;
    logic        [CONTEXTS-1:0][LEVEL-1:0][  Z_W-1:0] own_z_q;
    logic        [CONTEXTS-1:0][LEVEL-1:0][CTR_W-1:0] own_c_q;
    sit_resid_t                                       parent_z;
    sit_center_t                                      parent_c;

    always_ff @(posedge clk) begin
      if (second_write) begin
        parent_c_q[write_ctx_i] <= parent_c_i[LEVEL-1:0];
        own_z_q[write_ctx_i]    <= second_i.z[LEVEL-1:0];
        own_c_q[write_ctx_i]    <= second_i.c[LEVEL-1:0];
      end else if (sibling_write) begin
        own_z_q[write_ctx_i] <= sibling_i.z[LEVEL-1:0];
        own_c_q[write_ctx_i] <= sibling_i.c[LEVEL-1:0];
      end
    end

    // The root vector is the parent vector of the top level, read as the
    // node's own vector
    assign parent_z = sit_resid_t'(parent_z_q[store_phase_q]);
    assign parent_c = sit_center_t'(parent_c_q[store_phase_q]);

    always_comb begin
      read_parent_z_o = entry_read ? parent_z : '0;
      read_parent_c_o = entry_read ? parent_c : '0;
      read_own_z_o    = '0;
      read_own_c_o    = '0;
      if (entry_read) begin
        read_own_z_o = sit_resid_t'(own_z_q[store_phase_q]);
        read_own_c_o = sit_center_t'(own_c_q[store_phase_q]);
      end
      if (root_read) begin
        read_own_z_o = parent_z;
        read_own_c_o = parent_c;
      end
    end
  end else begin : g_leaf
    sit_resid_t parent_z;

    assign parent_z = sit_resid_t'(parent_z_q[store_phase_q]);

    always_comb begin
      read_parent_z_o = entry_read ? parent_z : '0;
      read_parent_c_o = '0;
      read_own_z_o    = root_read ? parent_z : '0;
      read_own_c_o    = '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_i |-> !(sibling_write_i && second_write_i));
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_read && root_read));
`endif

endmodule
