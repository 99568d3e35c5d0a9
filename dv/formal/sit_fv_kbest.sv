// ============================================================================
// sit_fv_kbest.sv : Formal wrapper for one K-best lane
// ============================================================================

module sit_fv_kbest
  import sit_pkg::*;
(
    input logic                        clk,
    input logic                        load_any,
    input sit_ctx_load_t               load_data,
    input sit_labels_t   [        1:0] labels,
    input logic                        ready_any
);

  logic              rst_n;
  logic [TIME_W-1:0] cycle_q;
  logic              settled_q;
  logic              ready_q;

  // One reset cycle from the initial value, then free running
  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // The counter starts from any value. The schedule registers without a
  // reset follow it from the second cycle after the reset.
  always_ff @(posedge clk) begin
    cycle_q   <= cycle_q + 1'b1;
    settled_q <= rst_n;
    ready_q   <= settled_q;
  end

  // ==========================================================================
  // Lane under proof
  // ==========================================================================

  logic        load_valid;
  logic        free;
  logic        res_valid;
  logic        res_ready;
  // Only the valid bit, the beat and the tag of a result are checked
  /* verilator lint_off UNUSEDSIGNAL */
  sit_result_t res;
  /* verilator lint_on UNUSEDSIGNAL */

  sit_kbest_lane #(
      .load_t(sit_ctx_load_t),
      .res_t (sit_result_t)
  ) u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle_i     (cycle_q),
      .load_valid_i(load_valid),
      .load_i      (load_data),
      .labels_i    (labels),
      .free_o      (free),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready),
      .res_o       (res)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // A load follows a cycle in which the lane was free, as the dispatch unit
  // decides it. The port takes a beat at the latest in the third cycle of
  // its offer, so a result has left before the next one of the lane is due.
  logic       free_q;
  logic [1:0] wait_q;

  assign load_valid = rst_n && load_any;
  assign res_ready  = ready_any || (wait_q == 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= 1'b0;
      wait_q <= '0;
    end else begin
      free_q <= free;
      if (!res_valid || res_ready) wait_q <= '0;
      else wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && load_any) assume (free_q);
  end

  // ==========================================================================
  // Watched vectors
  // ==========================================================================

  // Two loads, A and then B, carry a mark in the low symbol index bits and
  // every other load carries none. A and B are any two loads, so a property
  // stated for them holds for every load and every pair.
  localparam logic [1:0] MARK_A = 2'd1;
  localparam logic [1:0] MARK_B = 2'd2;
  localparam logic [1:0] MARK_NONE = 2'd0;

  logic [      1:0] in_mark;
  logic [      1:0] out_mark;
  logic             offer;
  logic             held_q;
  logic [      2:1] in_q;
  logic [      2:1] out_q;
  logic [      2:1][TIME_W-1:0] time_q;
  logic [      2:1][TIME_W-1:0] age;

  assign in_mark  = load_data.tag.sym_idx[1:0];
  assign out_mark = res.head.tag.sym_idx[1:0];
  // Beat 0 of a result that was not offered in the cycle before
  assign offer    = res_valid && (res.beat == 2'd0) && !held_q;
  assign age[1]   = cycle_q - time_q[1];
  assign age[2]   = cycle_q - time_q[2];

  always_comb begin
    if (rst_n && load_valid) begin
      assume (in_mark inside {MARK_NONE, MARK_A, MARK_B});
      if (in_mark == MARK_A) assume (!in_q[1]);
      if (in_mark == MARK_B) assume (in_q[1] && !in_q[2]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      in_q   <= '0;
      out_q  <= '0;
    end else begin
      held_q <= res_valid && (res.beat == 2'd0) && !res_ready;
      for (int mark = 1; mark <= 2; mark++) begin
        if (load_valid && (in_mark == 2'(mark))) begin
          in_q[mark]   <= 1'b1;
          time_q[mark] <= cycle_q;
        end
        if (offer && (out_mark == 2'(mark))) out_q[mark] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  localparam logic [TIME_W-1:0] DUE_AGE = TIME_W'(L_KB);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // A result leaves exactly L_KB cycles after its load, once, in order
      if (offer) begin
        a_kb_mark_legal : assert (out_mark inside {MARK_NONE, MARK_A, MARK_B});
        if (out_mark == MARK_A) a_kb_a_on_time : assert (in_q[1] && !out_q[1] && (age[1] == DUE_AGE));
        if (out_mark == MARK_B) a_kb_b_on_time : assert (in_q[2] && !out_q[2] && (age[2] == DUE_AGE));
        if (out_mark == MARK_B) a_kb_order : assert (out_q[1]);
      end
      if (in_q[1] && !out_q[1] && (age[1] == DUE_AGE)) begin
        a_kb_a_offered : assert (offer && (out_mark == MARK_A));
      end
      if (in_q[2] && !out_q[2] && (age[2] == DUE_AGE)) begin
        a_kb_b_offered : assert (offer && (out_mark == MARK_B));
      end
    end
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  // The schedule of the lane, as functions of the load time t and the cycle
  localparam int unsigned FRAME_LEAD = 67;
  localparam int unsigned READ_OFFSET = 1201;
  localparam int unsigned START_OFFSET = 1202;
  localparam int unsigned END_OFFSET = 1266;
  localparam int unsigned CLEAR_LEAD = 640;
  localparam int unsigned VEC_W = $bits(sit_kb_vec_t);

  function automatic logic [6:0] frame_of(input logic [TIME_W-1:0] t);
    logic [TIME_W-1:0] lead;
    lead = t + TIME_W'(FRAME_LEAD);
    return lead[10:4];
  endfunction

  // Age of the constants write, of the start, of the end and of the clear
  function automatic logic [TIME_W-1:0] write_age(input logic [TIME_W-1:0] t);
    return TIME_W'(4'(4'd4 - t[3:0])) + 1'b1;
  endfunction

  function automatic logic [TIME_W-1:0] start_age(input logic [TIME_W-1:0] t);
    logic [TIME_W-1:0] lead;
    lead = t + TIME_W'(FRAME_LEAD);
    return TIME_W'(1269) - TIME_W'(lead[3:0]) + TIME_W'(lead[5:4]);
  endfunction

  function automatic logic [TIME_W-1:0] clear_age(input logic [TIME_W-1:0] t);
    logic [TIME_W-1:0] lead;
    lead = t + TIME_W'(FRAME_LEAD);
    return TIME_W'(1480) - TIME_W'(lead[3:0]);
  endfunction

  // Frame event of a phase: turn slot equal to the frame's low bits
  function automatic logic event_hit(input logic [TIME_W-1:0] phase);
    return (phase[3:2] == 2'b00) && (phase[1:0] == phase[5:4]);
  endfunction

  function automatic logic [6:0] event_frame(input logic [TIME_W-1:0] phase);
    return phase[10:4];
  endfunction

  function automatic logic mark_ok(input sit_tag_t tag, input logic [TIME_W-1:0] t);
    return (tag.sym_idx[1:0] inside {MARK_NONE, MARK_A, MARK_B})
        && ((tag.sym_idx[1:0] != MARK_A) || (in_q[1] && (t == time_q[1])))
        && ((tag.sym_idx[1:0] != MARK_B) || (in_q[2] && (t == time_q[2])));
  endfunction

  // Words of the vector RAM
  sit_kb_vec_t [127:0] word;

  for (genvar frame = 0; frame < 128; frame++) begin : g_word
    logic [511:0] raw;
    assign raw = {u_lane.u_vec.g_macros.g_row[0].g_column[1].g_256.u_macro.words[frame],
                  u_lane.u_vec.g_macros.g_row[0].g_column[0].g_256.u_macro.words[frame]};
    assign word[frame] = sit_kb_vec_t'(raw[VEC_W-1:0]);
  end

  logic         loaded_q;
  logic [  4:0] since_q;
  logic [511:0] read_raw;
  sit_kb_vec_t  read_word;

  assign read_raw  = {u_lane.u_vec.g_macros.g_row[0].g_column[1].g_256.u_macro.rd_out,
                      u_lane.u_vec.g_macros.g_row[0].g_column[0].g_256.u_macro.rd_out};
  assign read_word = sit_kb_vec_t'(read_raw[VEC_W-1:0]);

  // Cycles since the last load, held at 31
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      since_q  <= '1;
    end else if (load_valid) begin
      loaded_q <= 1'b1;
      since_q  <= 5'd1;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  logic [TIME_W-1:0] last;
  logic [TIME_W-1:0] last_age;
  logic [TIME_W-1:0] read_phase;
  logic [TIME_W-1:0] start_phase;
  logic [TIME_W-1:0] end_phase;

  assign last        = u_lane.load_time_q;
  assign last_age    = cycle_q - last;
  assign read_phase  = cycle_q - TIME_W'(READ_OFFSET);
  assign start_phase = cycle_q - TIME_W'(START_OFFSET);
  assign end_phase   = cycle_q - TIME_W'(END_OFFSET);

  // The first cycle after the reset holds the reset values
  always_ff @(posedge clk) begin
    if (rst_n && !settled_q) begin
      l_fresh :
      assert ((u_lane.live_q == '0) && (u_lane.busy_q == '0) && !u_lane.pending_q
              && !u_lane.write_now && !u_lane.vec_en && !u_lane.start_valid && !u_lane.end_valid
              && !u_lane.clear_q && (u_lane.u_leaf.entry_valid_q == '0)
              && (u_lane.u_leaf.entry_due_q == '0) && (u_lane.u_leaf.head_q == '0)
              && (u_lane.u_leaf.tail_q == '0) && (u_lane.u_leaf.beat_q == '0) && !loaded_q
              && (since_q == '1) && (in_q == '0) && (out_q == '0) && (wait_q == '0) && !held_q
              && (u_lane.now_q == cycle_q[11:0]));
    end
  end

  // The second cycle after the reset finds no live frame yet
  always_ff @(posedge clk) begin
    if (rst_n && settled_q && !ready_q) begin
      l_fresh_live : assert ((u_lane.live_q == '0) && !u_lane.start_valid && !u_lane.end_valid);
    end
  end

  // Schedule, load and write
  always_ff @(posedge clk) begin
    if (rst_n && settled_q) begin
      l_now : assert (u_lane.now_q == cycle_q[11:0]);
      l_clear :
      assert ((u_lane.clear_q == (cycle_q[3:0] == 4'd5))
              && (u_lane.clear_frame_q == event_frame(cycle_q + TIME_W'(CLEAR_LEAD))));
      l_start :
      assert ((u_lane.start_valid == (event_hit(start_phase)
                                      && u_lane.live_q[event_frame(start_phase)]))
              && (u_lane.start_slot == start_phase[5:4]));
      l_end :
      assert ((u_lane.end_valid == (event_hit(end_phase) && u_lane.live_q[event_frame(end_phase)]))
              && (u_lane.end_slot == end_phase[5:4]));
      l_read :
      assert ((u_lane.vec_we == u_lane.write_now)
              && (u_lane.vec_en == (u_lane.write_now || event_hit(read_phase)))
              && (u_lane.vec_addr == (u_lane.write_now ? u_lane.load_frame_q
                                                       : event_frame(read_phase))));
      if (ready_q && event_hit(start_phase)) begin
        l_read_data : assert (read_word == word[event_frame(start_phase)]);
      end
      if (!loaded_q) begin
        l_idle :
        assert ((u_lane.busy_q == '0) && !u_lane.pending_q && !u_lane.write_now
                && (u_lane.live_q == '0) && (since_q == '1));
      end else begin
        l_busy : assert (u_lane.busy_q == ((since_q <= 14) ? 4'(15 - since_q) : 4'd0));
        l_pending : assert (u_lane.pending_q == (32'(since_q) <= write_age(last)));
        l_write : assert (u_lane.write_now == (32'(since_q) == write_age(last)));
        l_load_frame : assert (u_lane.load_frame_q == frame_of(last));
        l_load_mark : assert (mark_ok(u_lane.load_q.tag, last));
        l_since : assert ((since_q != '0) && ((since_q == '1) || (last_age == 32'(since_q))));
      end
      l_free : assert (free_q == (!loaded_q || (since_q >= 5'd16)));
    end
  end

  // Frames in flight: the word holds its own load, which lies between the
  // write and the clear, at least 16 cycles before the next frame's load
  for (genvar frame = 0; frame < 128; frame++) begin : g_frame
    logic [TIME_W-1:0] t;
    logic [TIME_W-1:0] frame_age;
    logic [TIME_W-1:0] next_t;

    assign t         = word[frame].release_time - TIME_W'(L_KB);
    assign frame_age = cycle_q - t;
    assign next_t    = word[(frame+1)%128].release_time - TIME_W'(L_KB);

    always_ff @(posedge clk) begin
      if (rst_n && settled_q && u_lane.live_q[frame]) begin
        l_live :
        assert (loaded_q && (frame_of(t) == 7'(frame)) && (frame_age > write_age(t))
                && (frame_age <= clear_age(t)) && mark_ok(word[frame].tag, t)
                && ((t == last) || (frame_age >= 32'(since_q) + 16)));
        if (u_lane.live_q[(frame+1)%128]) l_live_spacing : assert ($signed(next_t - t) >= 16);
      end
    end
  end

  // Leaf slots: the vector of the slot's last start while its frame is live
  for (genvar slot = 0; slot < KB_SLOTS; slot++) begin : g_slot
    logic [TIME_W-1:0] phase;
    logic [TIME_W-1:0] started;
    logic [       6:0] frame;

    // Last start of the slot before this cycle
    assign phase   = cycle_q - 1'b1 - TIME_W'(START_OFFSET) - TIME_W'(17 * slot);
    assign started = cycle_q - 1'b1 - TIME_W'(phase[5:0]);
    assign frame   = event_frame(started - TIME_W'(START_OFFSET));

    always_ff @(posedge clk) begin
      if (rst_n && settled_q && u_lane.live_q[frame]) begin
        l_slot :
        assert ((u_lane.u_leaf.vec_q[slot].tag == word[frame].tag)
                && (u_lane.u_leaf.early_q[slot] == word[frame].release_time - 1'b1));
      end
    end
  end

  // Result queue: entries of ended frames, in order, 16 cycles apart, each
  // taken within eleven cycles of its release
  localparam int unsigned ENTRIES = 3;

  logic [ENTRIES-1:0][TIME_W-1:0] release_of;
  logic [ENTRIES-1:0][       6:0] entry_frame;
  logic [1:0]                     count;
  logic [1:0]                     head;
  logic [TIME_W-1:0]              head_release;

  assign head         = u_lane.u_leaf.head_q;
  assign head_release = release_of[head];
  assign count = 2'(u_lane.u_leaf.entry_valid_q[0]) + 2'(u_lane.u_leaf.entry_valid_q[1])
      + 2'(u_lane.u_leaf.entry_valid_q[2]);

  function automatic logic [1:0] ring(input logic [1:0] entry, input int unsigned step);
    return 2'((32'(entry) + step) % ENTRIES);
  endfunction

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    assign release_of[entry]  = u_lane.u_leaf.entry_early_q[entry] + 1'b1;
    assign entry_frame[entry] = frame_of(release_of[entry] - TIME_W'(L_KB));

    always_ff @(posedge clk) begin
      if (rst_n && settled_q) begin
        l_entry_valid :
        assert (u_lane.u_leaf.entry_valid_q[entry]
                == ((count != 0) && (2'((32'(entry) + ENTRIES - 32'(head)) % ENTRIES) < count)));
        if (u_lane.u_leaf.entry_valid_q[entry]) begin
          l_entry :
          assert (u_lane.live_q[entry_frame[entry]]
                  && (word[entry_frame[entry]].release_time == release_of[entry])
                  && (word[entry_frame[entry]].tag == u_lane.u_leaf.entry_q[entry].tag)
                  && ($signed(cycle_q - release_of[entry]) <= 11)
                  && ($signed(release_of[entry] - cycle_q) <= 26)
                  && (cycle_q - (release_of[entry] - TIME_W'(L_KB))
                      > start_age(release_of[entry] - TIME_W'(L_KB)) + 64)
                  && (u_lane.u_leaf.entry_due_q[entry] == ($signed(cycle_q - release_of[entry]) >= 0)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && settled_q) begin
      l_tail : assert ((head < 2'd3) && (u_lane.u_leaf.tail_q == ring(head, 32'(count))));
      if (count >= 2) begin
        l_queue_order :
        assert ($signed(release_of[ring(head, 1)] - head_release) >= 16);
      end
      if (count == 3) begin
        l_queue_order_2 :
        assert ($signed(release_of[ring(head, 2)] - release_of[ring(head, 1)]) >= 16);
      end
      l_wait : assert (wait_q <= 2'd2);
      if ((count != 0) && u_lane.u_leaf.entry_due_q[head]) begin
        l_port :
        assert ((cycle_q - head_release <= TIME_W'(3 * u_lane.u_leaf.beat_q + wait_q))
                && (cycle_q - head_release >= TIME_W'(u_lane.u_leaf.beat_q))
                && (held_q == ((u_lane.u_leaf.beat_q == 2'd0) && (wait_q != 2'd0))));
      end else begin
        l_port_idle : assert ((u_lane.u_leaf.beat_q == 2'd0) && (wait_q == 2'd0) && !held_q);
      end
    end
  end

  // Watched vectors on their way: the pending load, the live frame, the
  // queue entry
  for (genvar mark = 1; mark <= 2; mark++) begin : g_watch
    logic [6:0] frame;
    logic       queued;

    assign frame = frame_of(time_q[mark]);
    always_comb begin
      queued = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_lane.u_leaf.entry_valid_q[entry]
            && (u_lane.u_leaf.entry_q[entry].tag.sym_idx[1:0] == 2'(mark))) queued = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && settled_q && in_q[mark] && !out_q[mark]) begin
        l_watch_age : assert ((age[mark] != 0) && (age[mark] <= DUE_AGE));
        if (age[mark] <= write_age(time_q[mark])) begin
          l_watch_pending :
          assert (loaded_q && (last == time_q[mark]) && (32'(since_q) == age[mark]));
        end else begin
          l_watch_live :
          assert (u_lane.live_q[frame] && (word[frame].tag.sym_idx[1:0] == 2'(mark))
                  && (word[frame].release_time == time_q[mark] + TIME_W'(L_KB)));
        end
        if (age[mark] > start_age(time_q[mark]) + 64) l_watch_queued : assert (queued);
      end
      if (rst_n && settled_q && (mark == 2) && in_q[2]) begin
        l_order_in :
        assert (in_q[1] && (out_q[1] || ((time_q[2] - time_q[1] >= 16)
                                          && (time_q[2] - time_q[1] <= DUE_AGE))));
      end
      if (rst_n && settled_q && out_q[mark] && queued) begin
        l_watch_done :
        assert ((u_lane.u_leaf.entry_q[head].tag.sym_idx[1:0] == 2'(mark))
                && ((u_lane.u_leaf.beat_q != 2'd0) || held_q));
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_kb_a_out : cover (offer && (out_mark == MARK_A));
    end
  end

endmodule
