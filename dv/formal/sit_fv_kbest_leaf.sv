// ============================================================================
// sit_fv_kbest_leaf.sv : Formal wrapper for the K-best leaf unit
// ============================================================================

module sit_fv_kbest_leaf
  import sit_pkg::*;
(
    input logic                     clk,
    input logic                     start_any,
    input sit_kb_vec_t              start_vec,
    input logic                     leaf_valid,
    input logic        [       1:0] leaf_slot,
    input sit_kb_leaf_t             leaf,
    input sit_labels_t [       1:0] labels,
    input logic                     ready_any
);

  logic              rst_n;
  logic [TIME_W-1:0] cycle_q;

  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_ff @(posedge clk) cycle_q <= cycle_q + 1'b1;

  // ==========================================================================
  // Frame schedule of the lane
  // ==========================================================================

  // Slot s has an event in every cycle c with (c - 1202) mod 64 = 17s, as
  // in the lane. The event ends the slot's open vector and may start the
  // vector of the frame, if that frame was loaded.
  localparam logic [TIME_W-1:0] EVENT_BASE = TIME_W'(1202);
  localparam int unsigned       WINDOW_LOW = 75;
  localparam int unsigned       WINDOW_HIGH = 90;

  logic [TIME_W-1:0] phase;
  logic              hit;
  logic [       1:0] slot;
  logic              start_valid;
  logic              end_valid;
  logic [       3:0] open_q;

  assign phase       = cycle_q - EVENT_BASE;
  assign hit         = (phase[3:2] == 2'b00) && (phase[1:0] == phase[5:4]);
  assign slot        = phase[5:4];
  assign start_valid = rst_n && hit && start_any;
  assign end_valid   = rst_n && hit && open_q[slot];

  always_ff @(posedge clk) begin
    if (!rst_n) open_q <= '0;
    else if (hit) open_q[slot] <= start_any;
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic        res_valid;
  logic        res_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  sit_result_t res;
  /* verilator lint_on UNUSEDSIGNAL */

  sit_kbest_leaf #(
      .res_t(sit_result_t)
  ) u_leaf (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle_i      (cycle_q),
      .labels_i     (labels),
      .start_valid_i(start_valid),
      .start_slot_i (slot),
      .start_i      (start_vec),
      .leaf_valid_i (rst_n && leaf_valid),
      .leaf_slot_i  (leaf_slot),
      .leaf_i       (leaf),
      .end_valid_i  (end_valid),
      .end_slot_i   (slot),
      .res_valid_o  (res_valid),
      .res_ready_i  (res_ready),
      .res_o        (res)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Release times as the lane writes them. A vector loaded in cycle t takes
  // frame (t + 67) / 16, starts in cycle 16f + 1202 + s and is released in
  // cycle t + L_KB, so its release lies 75 to 90 cycles after 16f + 1202.
  // Loads lie at least 16 cycles apart, and so do the releases of the
  // vectors of two neighbouring frames.
  logic [TIME_W-1:0] release_time;
  logic [TIME_W-1:0] base;
  logic [TIME_W-1:0] last_release_q;
  logic [       5:0] since_start_q;
  logic [       1:0] wait_q;

  assign release_time = start_vec.release_time;
  assign base         = cycle_q - TIME_W'(slot);
  assign res_ready    = ready_any || (wait_q == 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start_q <= '1;
      wait_q        <= '0;
    end else begin
      if (start_valid) begin
        since_start_q  <= 6'd1;
        last_release_q <= release_time;
      end else if (since_start_q != '1) begin
        since_start_q <= since_start_q + 1'b1;
      end
      if (!res_valid || res_ready) wait_q <= '0;
      else wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (start_valid) begin
      assume (release_time - base >= TIME_W'(WINDOW_LOW));
      assume (release_time - base <= TIME_W'(WINDOW_HIGH));
      if (since_start_q <= 6'd17) assume ($signed(release_time - last_release_q) >= 16);
    end
  end

  // ==========================================================================
  // Watched vector
  // ==========================================================================

  // One started vector, A, carries a mark in the low symbol index bits.
  // A is any vector, so the properties hold for every vector.
  logic              in_mark;
  logic              out_mark;
  logic              offer;
  logic              held_q;
  logic              in_q;
  logic              out_q;
  logic [TIME_W-1:0] due_q;

  assign in_mark  = start_vec.tag.sym_idx[0];
  assign out_mark = res.head.tag.sym_idx[0];
  assign offer    = res_valid && (res.beat == 2'd0) && !held_q;

  always_comb begin
    if (start_valid && in_mark) assume (!in_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      in_q   <= 1'b0;
      out_q  <= 1'b0;
    end else begin
      held_q <= res_valid && (res.beat == 2'd0) && !res_ready;
      if (start_valid && in_mark) begin
        in_q  <= 1'b1;
        due_q <= release_time;
      end
      if (offer && out_mark) out_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (offer && out_mark) a_leaf_on_time : assert (in_q && !out_q && (cycle_q == due_q));
      if (in_q && !out_q && (cycle_q == due_q)) a_leaf_offered : assert (offer && out_mark);
      if (offer && !out_mark) a_leaf_other : assert (!in_q || out_q || (cycle_q != due_q));
    end
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  localparam int unsigned ENTRIES = 3;

  logic [3:0][TIME_W-1:0] slot_release;
  logic [3:0][TIME_W-1:0] slot_base;
  logic [3:0][       6:0] slot_age;
  logic [1:0]             slot_of_last;
  logic                   watched_in_slot;
  logic                   watched_queued;

  // Last event of each slot before this cycle, and the base of its frame
  for (genvar s = 0; s < 4; s++) begin : g_slot
    logic [TIME_W-1:0] back;

    assign back            = cycle_q - 1'b1 - EVENT_BASE - TIME_W'(17 * s);
    assign slot_age[s]     = 7'(back[5:0]) + 1'b1;
    assign slot_base[s]    = cycle_q - TIME_W'(slot_age[s]) - TIME_W'(s);
    assign slot_release[s] = u_leaf.early_q[s] + 1'b1;

    always_ff @(posedge clk) begin
      if (rst_n && u_leaf.open_q[s]) begin
        l_slot_window :
        assert ((slot_release[s] - slot_base[s] >= TIME_W'(WINDOW_LOW))
                && (slot_release[s] - slot_base[s] <= TIME_W'(WINDOW_HIGH)));
        l_slot_since : assert (slot_age[s] >= 7'(since_start_q));
        l_slot_mark :
        assert (!u_leaf.vec_q[s].tag.sym_idx[0]
                || (in_q && !out_q && (slot_release[s] == due_q)));
      end
    end
  end

  // Open slots in start order, 16 cycles apart
  for (genvar s = 0; s < 4; s++) begin : g_pair
    for (genvar r = 0; r < 4; r++) begin : g_other
      if (s != r) begin : g_distinct
        always_ff @(posedge clk) begin
          if (rst_n && u_leaf.open_q[s] && u_leaf.open_q[r] && (slot_age[s] > slot_age[r])) begin
            l_slot_order : assert ($signed(slot_release[r] - slot_release[s]) >= 16);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      l_open : assert (u_leaf.open_q == open_q);
      l_wait : assert (wait_q <= 2'd2);
      l_watch_in : assert (in_q || !out_q);
      if (since_start_q != '1) begin
        l_last :
        assert (u_leaf.open_q[slot_of_last] && (slot_age[slot_of_last] == 7'(since_start_q))
                && (slot_release[slot_of_last] == last_release_q));
      end
      if (in_q && !out_q) begin
        l_watch_due : assert (due_q - cycle_q <= TIME_W'(WINDOW_HIGH));
        l_watch_place : assert (watched_in_slot || watched_queued);
      end
    end
  end

  always_comb begin
    slot_of_last    = '0;
    watched_in_slot = 1'b0;
    watched_queued  = 1'b0;
    for (int s = 0; s < 4; s++) begin
      if (32'(slot_age[s]) == 32'(since_start_q)) slot_of_last = 2'(s);
      if (u_leaf.open_q[s] && u_leaf.vec_q[s].tag.sym_idx[0]) watched_in_slot = 1'b1;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (u_leaf.entry_valid_q[e] && u_leaf.entry_q[e].tag.sym_idx[0]) watched_queued = 1'b1;
    end
  end

  // Result queue: entries in order, 16 cycles apart, each taken within
  // eleven cycles of its release
  logic [ENTRIES-1:0][TIME_W-1:0] entry_release;
  logic [        1:0]             count;
  logic [        1:0]             head;
  logic [        1:0]             newest;
  logic [TIME_W-1:0]              head_release;

  function automatic logic [1:0] ring(input logic [1:0] entry, input int unsigned step);
    return 2'((32'(entry) + step) % ENTRIES);
  endfunction

  assign head         = u_leaf.head_q;
  assign head_release = entry_release[head];
  assign newest       = ring(head, ENTRIES - 1 + 32'(count));
  assign count = 2'(u_leaf.entry_valid_q[0]) + 2'(u_leaf.entry_valid_q[1])
      + 2'(u_leaf.entry_valid_q[2]);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    assign entry_release[e] = u_leaf.entry_early_q[e] + 1'b1;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        l_entry_valid :
        assert (u_leaf.entry_valid_q[e]
                == ((count != 0) && (2'((32'(e) + ENTRIES - 32'(head)) % ENTRIES) < count)));
        if (u_leaf.entry_valid_q[e]) begin
          l_entry :
          assert ((cycle_q - entry_release[e] + 32'd26 <= 32'd37)
                  && (u_leaf.entry_due_q[e] == (cycle_q - entry_release[e] <= 32'd11)));
          l_entry_mark :
          assert (!u_leaf.entry_q[e].tag.sym_idx[0]
                  || (in_q && (entry_release[e] == due_q)
                      && (!out_q || ((32'(e) == 32'(head))
                                     && ((u_leaf.beat_q != 2'd0) || held_q)))));
        end
      end
    end
  end

  for (genvar s = 0; s < 4; s++) begin : g_after_queue
    always_ff @(posedge clk) begin
      if (rst_n && (count != 0) && u_leaf.open_q[s]) begin
        l_slot_after_queue : assert ($signed(slot_release[s] - entry_release[newest]) >= 16);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      l_tail : assert ((head < 2'd3) && (u_leaf.tail_q == ring(head, 32'(count))));
      if (count >= 2) begin
        l_queue_order : assert ($signed(entry_release[ring(head, 1)] - head_release) >= 16);
      end
      if (count == 3) begin
        l_queue_order_2 :
        assert ($signed(entry_release[ring(head, 2)] - entry_release[ring(head, 1)]) >= 16);
      end
      if ((count != 0) && u_leaf.entry_due_q[head]) begin
        l_port :
        assert ((cycle_q - head_release <= TIME_W'(3 * u_leaf.beat_q + wait_q))
                && (cycle_q - head_release >= TIME_W'(u_leaf.beat_q))
                && (held_q == ((u_leaf.beat_q == 2'd0) && (wait_q != 2'd0))));
      end else begin
        l_port_idle : assert ((u_leaf.beat_q == 2'd0) && (wait_q == 2'd0) && !held_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_leaf_out : cover (offer && out_mark);
      c_leaf_full : cover (count == 2'd3);
    end
  end

endmodule
