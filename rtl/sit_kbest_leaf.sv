// ============================================================================
// sit_kbest_leaf.sv : K-best list leaf rule and result
// ============================================================================

module sit_kbest_leaf
  import sit_pkg::*;
#(
    parameter type res_t = sit_result_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [TIME_W-1:0]   cycle_i,
    input  sit_labels_t [       1:0]   labels_i,
    input  logic                       start_valid_i,
    input  logic        [       1:0]   start_slot_i,
    input  sit_kb_vec_t                start_i,
    input  logic                       leaf_valid_i,
    input  logic        [       1:0]   leaf_slot_i,
    input  sit_kb_leaf_t               leaf_i,
    input  logic                       end_valid_i,
    input  logic        [       1:0]   end_slot_i,
    output logic                       res_valid_o,
    input  logic                       res_ready_i,
    output res_t                       res_o
);

  localparam int unsigned SLOTS = KB_SLOTS;
  localparam int unsigned TREE_BITS = LLR_COUNT;
  // A lane ends a vector up to 26 cycles ahead of its release, and its ends
  // can be 13 cycles apart, so three results can be held at once (one due
  // and two waiting for their release times)
  localparam int unsigned ENTRIES = 3;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [TREE_BITS-1:0][PED_W-1:0] metrics_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Bits of the tree: level below n_levels, bit below the level's label
  // size, six bits per level up to eight levels and three above
  function automatic logic [TREE_BITS-1:0] existing_bits(input logic [LEVEL_W-1:0] levels,
                                                         input logic [LEVELS-1:0][2:0] bits);
    logic [TREE_BITS-1:0] result;
    for (int i = 0; i < TREE_BITS; i++) begin
      if (levels > LEVEL_W'(NARROW_LEVELS)) begin
        result[i] = (LEVEL_W'(i / LEVEL_BITS_WIDE) < levels) &&
            (3'(i % LEVEL_BITS_WIDE) < bits[i/LEVEL_BITS_WIDE]);
      end else begin
        result[i] = (LEVEL_W'(i / LEVEL_BITS) < levels) && (3'(i % LEVEL_BITS) < bits[i/LEVEL_BITS]);
      end
    end
    return result;
  endfunction

  // Tree bits of a set of path labels in either mapping
  function automatic logic [TREE_BITS-1:0] tree_bits(input sit_path_labels_t labels,
                                                     input logic wide);
    logic [TREE_BITS-1:0] result;
    for (int i = 0; i < TREE_BITS; i++) begin
      if (wide) result[i] = labels[i/LEVEL_BITS_WIDE][i%LEVEL_BITS_WIDE];
      else result[i] = labels[i/LEVEL_BITS][i%LEVEL_BITS];
    end
    return result;
  endfunction

  // Sorted stream of a tree bit
  function automatic int unsigned bit_stream(input int unsigned index, input logic wide);
    return wide ? index / (2 * LEVEL_BITS_WIDE) : index / (2 * LEVEL_BITS);
  endfunction

  // Label of a point index in one axis table
  function automatic logic [MAX_PAM_BITS-1:0] label_of(input logic [LABEL_BITS-1:0] table_bits,
                                                       input logic [2:0] bits,
                                                       input logic [PT_IDX_W-1:0] index);
    logic [MAX_PAM_BITS-1:0] label;
    logic [MAX_PAM_BITS-1:0] mask;
    label = '0;
    mask  = MAX_PAM_BITS'((7'd1 << bits) - 7'd1);
    for (int p = 1; p <= MAX_PAM_BITS; p++) begin
      for (int i = 0; i < (1 << p); i++) begin
        if ((bits == 3'(p)) && (index == PT_IDX_W'(i))) begin
          label = table_bits[label_offset(3'(p))+p*i+:MAX_PAM_BITS];
        end
      end
    end
    return label & mask;
  endfunction

  function automatic logic [PED_W-1:0] clamp_sum(input logic [PED_W-1:0] ped,
                                                 input logic [PED_W-1:0] clip);
    logic [PED_W:0] sum;
    sum = {1'b0, ped} + {1'b0, clip};
    return sum[PED_W] ? PED_MAX : sum[PED_W-1:0];
  endfunction

  // ==========================================================================
  // Vector state, one per slot
  // ==========================================================================

  sit_kb_vec_t      [SLOTS-1:0]                vec_q;
  logic             [SLOTS-1:0][   TIME_W-1:0] early_q;
  logic             [SLOTS-1:0]                open_q;
  logic             [SLOTS-1:0]                leaf_seen_q;
  logic             [SLOTS-1:0]                wide_q;
  logic             [SLOTS-1:0][TREE_BITS-1:0] exists_q;
  logic             [SLOTS-1:0][    PED_W-1:0] radius_q;
  sit_path_t        [SLOTS-1:0]                best_q;
  sit_path_labels_t [SLOTS-1:0]                ml_labels_q;
  metrics_t         [SLOTS-1:0]                cbar_q;

  // ==========================================================================
  // Stage 0: leaf register
  // ==========================================================================

  // The slot's leaf state for the leaf rule is taken with the leaf, so that
  // the slot select does not reach the compares. Leaves of one slot come
  // four cycles apart, and a leaf updates its slot two cycles after it
  // arrives, so the copy equals the state of the next cycle.
  logic                   leaf0_valid_q;
  logic       [      1:0] leaf0_slot_q;
  sit_kb_leaf_t           leaf0_q;
  logic                   leaf0_seen_q;
  logic       [PED_W-1:0] leaf0_radius_q;
  sit_path_t              leaf0_best_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) leaf0_valid_q <= 1'b0;
    else leaf0_valid_q <= leaf_valid_i;
  end

  always_ff @(posedge clk) begin
    if (leaf_valid_i) begin
      leaf0_slot_q   <= leaf_slot_i;
      leaf0_q        <= leaf_i;
      leaf0_seen_q   <= leaf_seen_q[leaf_slot_i];
      leaf0_radius_q <= radius_q[leaf_slot_i];
      leaf0_best_q   <= best_q[leaf_slot_i];
    end
  end

  // ==========================================================================
  // Stage 1: labels, clamp sums, leaf rule
  // ==========================================================================

  logic             [ LEVELS-1:0][      2:0] bits1;
  logic             [STREAMS-1:0][PED_W-1:0] clip1;
  sit_labels_t                               table1;
  sit_path_labels_t                          labels1;
  logic             [STREAMS-1:0][PED_W-1:0] clamp1;
  logic                                      accept1;

  logic                                      leaf1_valid_q;
  logic             [        1:0]            leaf1_slot_q;
  logic                                      accept1_q;
  logic             [  PED_W-1:0]            ped1_q;
  sit_path_t                                 path1_q;
  sit_path_labels_t                          labels1_q;
  logic             [STREAMS-1:0][PED_W-1:0] clamp1_q;

  assign bits1  = vec_q[leaf0_slot_q].pam_bits;
  assign clip1  = vec_q[leaf0_slot_q].clip_metric;
  assign table1 = labels_i[vec_q[leaf0_slot_q].tag.desc_slot];

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      labels1[level] = label_of(level[0] ? table1.label_i : table1.label_q, bits1[level],
                                leaf0_q.path[level]);
    end
    for (int k = 0; k < STREAMS; k++) begin
      clamp1[k] = clamp_sum(leaf0_q.ped, clip1[k]);
    end
  end

  // The PED and index vector compares run side by side
  assign accept1 = !leaf0_seen_q || (leaf0_q.ped < leaf0_radius_q) ||
      ((leaf0_q.ped == leaf0_radius_q) && (leaf0_q.path < leaf0_best_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) leaf1_valid_q <= 1'b0;
    else leaf1_valid_q <= leaf0_valid_q;
  end

  always_ff @(posedge clk) begin
    if (leaf0_valid_q) begin
      leaf1_slot_q <= leaf0_slot_q;
      accept1_q    <= accept1;
      ped1_q       <= leaf0_q.ped;
      path1_q      <= leaf0_q.path;
      labels1_q    <= labels1;
      clamp1_q     <= clamp1;
    end
  end

  // ==========================================================================
  // Stage 2: counter-hypothesis metrics
  // ==========================================================================

  // Every compare is made against the old state in parallel, and the leaf
  // decision and the differing bits only select among the results.
  logic     [TREE_BITS-1:0] differ2;
  logic     [  STREAMS-1:0] clamp_below_radius2;
  metrics_t                 cbar2;

  always_comb begin
    metrics_t         old;
    logic [PED_W-1:0] radius;
    logic             wide;
    old     = cbar_q[leaf1_slot_q];
    radius  = radius_q[leaf1_slot_q];
    wide    = wide_q[leaf1_slot_q];
    differ2 = tree_bits(labels1_q ^ ml_labels_q[leaf1_slot_q], wide) & exists_q[leaf1_slot_q];
    for (int k = 0; k < STREAMS; k++) begin
      clamp_below_radius2[k] = clamp1_q[k] < radius;
    end
    cbar2 = old;
    for (int i = 0; i < TREE_BITS; i++) begin
      int unsigned      stream;
      logic [PED_W-1:0] clamp;
      logic             clamp_below;
      logic             leaf_below;
      stream      = bit_stream(i, wide);
      clamp       = clamp1_q[stream];
      clamp_below = clamp < old[i];
      leaf_below  = ped1_q < old[i];
      if (!exists_q[leaf1_slot_q][i]) begin
        cbar2[i] = old[i];
      end else if (accept1_q) begin
        if (differ2[i]) cbar2[i] = clamp_below_radius2[stream] ? clamp : radius;
        else cbar2[i] = clamp_below ? clamp : old[i];
      end else if (differ2[i] && leaf_below) begin
        cbar2[i] = ped1_q;
      end
    end
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      leaf_seen_q <= '0;
    end else begin
      if (leaf1_valid_q && accept1_q) leaf_seen_q[leaf1_slot_q] <= 1'b1;
      if (end_valid_i) open_q[end_slot_i] <= 1'b0;
      if (start_valid_i) begin
        open_q[start_slot_i]      <= 1'b1;
        leaf_seen_q[start_slot_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (leaf1_valid_q) begin
      cbar_q[leaf1_slot_q] <= cbar2;
      if (accept1_q) begin
        radius_q[leaf1_slot_q]    <= ped1_q;
        best_q[leaf1_slot_q]      <= path1_q;
        ml_labels_q[leaf1_slot_q] <= labels1_q;
      end
    end
    if (start_valid_i) begin
      vec_q[start_slot_i]       <= start_i;
      early_q[start_slot_i]     <= start_i.release_time - TIME_W'(1);
      wide_q[start_slot_i]      <= start_i.n_levels > LEVEL_W'(NARROW_LEVELS);
      exists_q[start_slot_i]    <= existing_bits(start_i.n_levels, start_i.pam_bits);
      radius_q[start_slot_i]    <= PED_MAX;
      best_q[start_slot_i]      <= '0;
      ml_labels_q[start_slot_i] <= '0;
      cbar_q[start_slot_i]      <= {TREE_BITS{PED_MAX}};
    end
  end

  // ==========================================================================
  // Result queue
  // ==========================================================================

  typedef struct packed {
    sit_tag_t                        tag;
    logic [STREAMS-1:0][PERM_W-1:0]  perm;
    logic [LEVELS-1:0][PT_IDX_W-1:0] ml_idx;
    logic [PED_W-1:0]                lambda_ml;
    logic                            soft_en;
    logic                            wide;
    metrics_t                        cbar;
  } entry_t;

  // A result is due from the cycle after cycle_i equals release_time - 1,
  // so that the port is driven from flops
  entry_t [ENTRIES-1:0]             entry_q;
  logic   [ENTRIES-1:0][TIME_W-1:0] entry_early_q;
  logic   [ENTRIES-1:0]             entry_valid_q;
  logic   [ENTRIES-1:0]             entry_due_q;
  logic   [ENTRIES-1:0]             due_hit;
  logic   [ENTRY_W-1:0]             head_q;
  logic   [ENTRY_W-1:0]             tail_q;
  logic   [        1:0]             beat_q;
  entry_t                           snapshot;
  logic   [ TIME_W-1:0]             snapshot_early;
  logic                             snapshot_due;
  logic                             push;
  logic                             fire;
  logic                             result_done;

  function automatic logic [ENTRY_W-1:0] next_entry(input logic [ENTRY_W-1:0] entry);
    return (32'(entry) == ENTRIES - 1) ? '0 : entry + ENTRY_W'(1);
  endfunction

  always_comb begin
    snapshot.tag       = vec_q[end_slot_i].tag;
    snapshot.perm      = vec_q[end_slot_i].perm;
    snapshot.ml_idx    = best_q[end_slot_i];
    snapshot.lambda_ml = radius_q[end_slot_i];
    snapshot.soft_en   = vec_q[end_slot_i].soft_en;
    snapshot.wide      = wide_q[end_slot_i];
    snapshot.cbar      = cbar_q[end_slot_i];
  end

  assign snapshot_early = early_q[end_slot_i];
  assign snapshot_due   = (cycle_i == snapshot_early);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      due_hit[e] = entry_valid_q[e] && (cycle_i == entry_early_q[e]);
    end
  end

  // Queue reads by compare, so that no pointer value reads past the queue
  entry_t head_entry;
  logic   head_offer;
  logic   tail_valid;

  always_comb begin
    head_entry = entry_q[0];
    head_offer = 1'b0;
    tail_valid = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (head_q == ENTRY_W'(e)) begin
        head_entry = entry_q[e];
        head_offer = entry_valid_q[e] && entry_due_q[e];
      end
      if (tail_q == ENTRY_W'(e)) tail_valid = entry_valid_q[e];
    end
  end

  assign res_valid_o = head_offer;
  assign fire        = res_valid_o && res_ready_i;
  assign result_done = fire && (beat_q == 2'd3);

  // A full queue takes a result only in the cycle of the last beat of its
  // head. Otherwise the result is lost rather than the one on the port.
  assign push = end_valid_i && (!tail_valid || result_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_due_q   <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      beat_q        <= '0;
    end else begin
      entry_due_q <= entry_due_q | due_hit;
      if (fire) beat_q <= beat_q + 2'd1;
      if (result_done) begin
        entry_valid_q[head_q] <= 1'b0;
        entry_due_q[head_q]   <= 1'b0;
        head_q                <= next_entry(head_q);
      end
      if (push) begin
        entry_valid_q[tail_q] <= 1'b1;
        entry_due_q[tail_q]   <= snapshot_due;
        tail_q                <= next_entry(tail_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[tail_q]       <= snapshot;
      entry_early_q[tail_q] <= snapshot_early;
    end
  end

  // ==========================================================================
  // Result port
  // ==========================================================================

  // Beat j carries sorted stream j, I axis first, up to eight levels, and
  // sorted streams 2j and 2j+1 above
  logic [BITS_PER_STR-1:0][PED_W-1:0] beat_cbar;

  always_comb begin
    for (int b = 0; b < BITS_PER_STR; b++) begin
      logic        [ PERM_W-1:0] stream;
      logic        [LEVEL_W-1:0] level;
      int unsigned               bit_index;
      if (head_entry.wide) begin
        stream    = PERM_W'({beat_q, 1'b0} + PERM_W'(b / BITS_PER_STR_WIDE));
        level     = LEVEL_W'({stream, ((b % BITS_PER_STR_WIDE) < LEVEL_BITS_WIDE)});
        bit_index = 32'(level) * LEVEL_BITS_WIDE + (b % LEVEL_BITS_WIDE);
      end else begin
        stream    = PERM_W'(beat_q);
        level     = LEVEL_W'({stream, (b < LEVEL_BITS)});
        bit_index = 32'(level) * LEVEL_BITS + (b % LEVEL_BITS);
      end
      beat_cbar[b] = head_entry.cbar[bit_index];
    end
  end

  always_comb begin
    res_o                = '0;
    res_o.beat           = beat_q;
    res_o.head.tag       = head_entry.tag;
    res_o.head.perm      = head_entry.perm;
    res_o.head.ml_idx    = head_entry.ml_idx;
    res_o.head.lambda_ml = head_entry.lambda_ml;
    if (head_entry.soft_en) res_o.cbar = beat_cbar;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  function automatic logic path_within(input sit_path_t path, input logic [LEVEL_W-1:0] levels);
    for (int level = 0; level < LEVELS; level++) begin
      if ((LEVEL_W'(level) >= levels) && (path[level] != '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [SLOTS-1:0][4:0] leaf_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_count_q <= '0;
    end else begin
      if (leaf_valid_i) leaf_count_q[leaf_slot_i] <= leaf_count_q[leaf_slot_i] + 5'd1;
      if (start_valid_i) leaf_count_q[start_slot_i] <= '0;
    end
  end

  // The end of a slot's vector may share its cycle with the next start,
  // because the snapshot reads the state before the start clears it
  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_valid_i |-> !open_q[start_slot_i] ||
                   (end_valid_i && (end_slot_i == start_slot_i)));
  a_leaf_open :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid_i |-> open_q[leaf_slot_i]);
  // The leaf state copy at the leaf register misses a start of its own cycle
  a_leaf_not_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   leaf_valid_i |-> !(start_valid_i && (start_slot_i == leaf_slot_i)));
  a_leaf_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   leaf_valid_i |-> 32'(leaf_count_q[leaf_slot_i]) < KB_TURNS);
  a_leaf_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
                   leaf0_valid_q |-> path_within(leaf0_q.path, vec_q[leaf0_slot_q].n_levels));
  a_end_open :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid_i |-> open_q[end_slot_i]);
  a_end_with_leaf :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid_i |-> leaf_seen_q[end_slot_i]);
  a_end_before_release :
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_valid_i |-> $signed(vec_q[end_slot_i].release_time - cycle_i) >= 8);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_valid_i |-> push);
  // A lane holds one result waiting for the LLR unit at a time
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry_checks
    a_due_at_head :
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_valid_q[entry] && entry_due_q[entry] |-> head_q == ENTRY_W'(entry));
  end
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (32'(head_q) < ENTRIES) && (32'(tail_q) < ENTRIES));
  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid_o && !res_ready_i |=> res_valid_o && $stable(res_o));
  a_result_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fire && (beat_q != 2'd3) |=> res_valid_o);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    logic leaf_hit;
    logic end_hit;
    assign leaf_hit = leaf_valid_i && (leaf_slot_i == 2'(slot));
    assign end_hit  = end_valid_i && (end_slot_i == 2'(slot));

    a_leaf_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) leaf_hit |=> !leaf_hit [* 3]);
    // A leaf has updated its slot by the edge that ends the second cycle after
    // it, so the snapshot may follow the slot's last leaf by three cycles
    a_end_after_leaf :
    assert property (@(posedge clk) disable iff (!rst_n) leaf_hit |-> !end_hit ##1 !end_hit [* 2]);
    a_start_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
                     start_valid_i && (start_slot_i == 2'(slot)) |->
                     !(leaf0_valid_q && (leaf0_slot_q == 2'(slot))) &&
                     !(leaf1_valid_q && (leaf1_slot_q == 2'(slot))));
  end
`endif

endmodule
