// ============================================================================
// sit_fv_kbest_front.sv : Formal wrapper for the K-best lane frame store
// ============================================================================

module sit_fv_kbest_front
  import sit_pkg::*;
(
    input logic                        clk,
    input logic                        load_any,
    input sit_ctx_load_t               load_data,
    input sit_labels_t   [        1:0] labels,
    input logic                        ready_any,
    input logic          [        6:0] frame_any
);

  logic              rst_n;
  logic [TIME_W-1:0] cycle_q;
  logic              settled_q;
  logic              ready_q;

  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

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
      .res_ready_i (ready_any),
      .res_o       (res)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic free_q;

  assign load_valid = rst_n && load_any;

  always_ff @(posedge clk) begin
    if (!rst_n) free_q <= 1'b0;
    else free_q <= free;
  end

  always_comb begin
    if (rst_n && load_any) assume (free_q);
  end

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


  // ==========================================================================
  // Watched frames and the vector RAM
  // ==========================================================================

  // Frame F is any frame, chosen at reset, and G the frame before it. The
  // vector RAM output is a cut point. After a read of F or G it returns the
  // word last written there, which the wrapper keeps, and any value after
  // every other read.
  localparam int unsigned WINDOW_LOW = 75;
  localparam int unsigned WINDOW_HIGH = 90;
  localparam logic        MARK_A = 1'b1;

  logic [6:0] frame_f_q;
  logic [6:0] frame_g;

  always_ff @(posedge clk) begin
    if (!rst_n) frame_f_q <= frame_any;
  end

  assign frame_g = frame_f_q - 1'b1;

  logic [1:0][TIME_W-1:0] kept_release_q;
  logic [1:0]             kept_mark_q;
  logic [1:0]             read_q;
  logic [1:0][       6:0] kept_frame;
  sit_kb_vec_t            read_word;

  assign kept_frame[0] = frame_f_q;
  assign kept_frame[1] = frame_g;
  assign read_word     = sit_kb_vec_t'(u_lane.vec_rdata);

  for (genvar k = 0; k < 2; k++) begin : g_kept
    always_ff @(posedge clk) begin
      if (u_lane.vec_en && u_lane.vec_we && (u_lane.vec_addr == kept_frame[k])) begin
        kept_release_q[k] <= u_lane.vec_wdata.release_time;
        kept_mark_q[k]    <= u_lane.vec_wdata.tag.sym_idx[0];
      end
      read_q[k] <= u_lane.vec_en && !u_lane.vec_we && (u_lane.vec_addr == kept_frame[k]);
    end

    always_comb begin
      if (read_q[k]) begin
        assume (read_word.release_time == kept_release_q[k]);
        assume (read_word.tag.sym_idx[0] == kept_mark_q[k]);
      end
    end
  end

  // ==========================================================================
  // Watched load
  // ==========================================================================

  // One load, A, carries a mark and goes to frame F. Because F and A are
  // free, the properties hold for every frame and every load.
  logic              in_mark;
  logic              in_q;
  logic              started_q;
  logic [TIME_W-1:0] time_q;
  logic [TIME_W-1:0] age;

  assign in_mark = load_data.tag.sym_idx[0];
  assign age     = cycle_q - time_q;

  always_comb begin
    if (rst_n && load_valid && in_mark) begin
      assume (!in_q);
      assume (frame_of(cycle_q) == frame_f_q);
    end
  end

  // ==========================================================================
  // Events of F and G
  // ==========================================================================


  logic [TIME_W-1:0] start_phase;
  logic [TIME_W-1:0] end_phase;
  logic              start_f;
  logic              start_g;
  logic              end_f;
  logic              open_f_q;
  logic              g_started_q;
  logic [TIME_W-1:0] g_release_q;
  logic [TIME_W-1:0] base;

  assign start_phase = cycle_q - TIME_W'(START_OFFSET);
  assign end_phase   = cycle_q - TIME_W'(END_OFFSET);
  assign start_f     = event_hit(start_phase) && (event_frame(start_phase) == frame_f_q);
  assign start_g     = event_hit(start_phase) && (event_frame(start_phase) == frame_g);
  assign end_f       = event_hit(end_phase) && (event_frame(end_phase) == frame_f_q);
  assign base        = cycle_q - TIME_W'(start_phase[5:4]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_q        <= 1'b0;
      started_q   <= 1'b0;
      open_f_q    <= 1'b0;
      g_started_q <= 1'b0;
    end else begin
      if (load_valid && in_mark) begin
        in_q   <= 1'b1;
        time_q <= cycle_q;
      end
      if (start_f && in_q) started_q <= 1'b1;
      if (start_f) open_f_q <= u_lane.start_valid;
      if (start_g) begin
        g_started_q <= u_lane.start_valid;
        g_release_q <= read_word.release_time;
      end
      if (start_f) g_started_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_lane.start_valid) begin
        a_front_start_event :
        assert (event_hit(start_phase) && (u_lane.start_slot == start_phase[5:4]));
      end
      if (u_lane.end_valid) begin
        a_front_end_event : assert (event_hit(end_phase) && (u_lane.end_slot == end_phase[5:4]));
      end
      if (start_f && u_lane.start_valid) begin
        a_front_window :
        assert ((read_word.release_time - base >= TIME_W'(WINDOW_LOW))
                && (read_word.release_time - base <= TIME_W'(WINDOW_HIGH)));
        if (g_started_q) begin
          a_front_spacing : assert ($signed(read_word.release_time - g_release_q) >= 16);
        end
        a_front_mark : assert ((read_word.tag.sym_idx[0] != MARK_A) || (in_q && !started_q));
      end
      if (start_f && in_q && !started_q) begin
        a_front_watched :
        assert (u_lane.start_valid && (read_word.tag.sym_idx[0] == MARK_A)
                && (read_word.release_time == time_q + TIME_W'(L_KB)));
      end
      if (end_f) a_front_end : assert (u_lane.end_valid == open_f_q);
    end
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  logic         loaded_q;
  logic [  4:0] since_q;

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
  logic [TIME_W-1:0] since_start_f;

  assign since_start_f = start_phase - TIME_W'({frame_f_q, 4'd0}) - TIME_W'(frame_f_q[1:0]);
  logic [TIME_W-1:0] last_age;
  logic [TIME_W-1:0] read_phase;

  assign last       = u_lane.load_time_q;
  assign last_age   = cycle_q - last;
  assign read_phase = cycle_q - TIME_W'(READ_OFFSET);

  always_ff @(posedge clk) begin
    if (rst_n && !settled_q) begin
      l_fresh :
      assert ((u_lane.live_q == '0) && (u_lane.busy_q == '0) && !u_lane.pending_q
              && !u_lane.write_now && !u_lane.vec_en && !u_lane.start_valid && !u_lane.end_valid
              && !u_lane.clear_q && !loaded_q && (since_q == '1) && !in_q && !started_q
              && !open_f_q && !g_started_q && (u_lane.now_q == cycle_q[11:0]));
    end
    if (rst_n && settled_q && !ready_q) begin
      l_fresh_live : assert ((u_lane.live_q == '0) && !u_lane.start_valid && !u_lane.end_valid);
    end
  end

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
      l_read_f :
      assert ((read_q[0] == (ready_q && event_hit(start_phase)
                             && (event_frame(start_phase) == frame_f_q)))
              && (read_q[1] == (ready_q && event_hit(start_phase)
                                && (event_frame(start_phase) == frame_g))));
      if (!loaded_q) begin
        l_idle :
        assert ((u_lane.busy_q == '0) && !u_lane.pending_q && !u_lane.write_now
                && (u_lane.live_q == '0) && (since_q == '1));
      end else begin
        l_busy : assert (u_lane.busy_q == ((since_q <= 14) ? 4'(15 - since_q) : 4'd0));
        l_pending : assert (u_lane.pending_q == (32'(since_q) <= write_age(last)));
        l_write : assert (u_lane.write_now == (32'(since_q) == write_age(last)));
        l_load_frame : assert (u_lane.load_frame_q == frame_of(last));
        l_load_mark :
        assert (((u_lane.load_q.tag.sym_idx[0] != MARK_A) || (in_q && (last == time_q)))
                && (!in_q || started_q || (last != time_q)
                    || (u_lane.load_q.tag.sym_idx[0] == MARK_A)));
        l_since : assert ((since_q != '0) && ((since_q == '1) || (last_age == 32'(since_q))));
      end
      l_free : assert (free_q == (!loaded_q || (since_q >= 5'd16)));
    end
  end

  // Watched frames: the kept word holds the frame's own load, which lies
  // between the write and the clear, at least 16 cycles before the next load
  for (genvar k = 0; k < 2; k++) begin : g_frame
    logic [TIME_W-1:0] t;
    logic [TIME_W-1:0] frame_age;

    assign t         = kept_release_q[k] - TIME_W'(L_KB);
    assign frame_age = cycle_q - t;

    always_ff @(posedge clk) begin
      if (rst_n && settled_q && u_lane.live_q[kept_frame[k]]) begin
        l_live :
        assert (loaded_q && (frame_of(t) == kept_frame[k]) && (frame_age > write_age(t))
                && (frame_age <= clear_age(t))
                && ((t == last) || ((last_age < frame_age) && (frame_age - last_age >= 32'd16)))
                && ((t != last) || ((since_q == '1) ? (frame_age >= 32'd31)
                                                    : (frame_age == 32'(since_q)))));
        if (k == 0) l_live_mark : assert ((kept_mark_q[k] != MARK_A) || (in_q && (t == time_q)));
        else l_live_other : assert (kept_mark_q[k] != MARK_A);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && settled_q) begin
      if (u_lane.live_q[frame_f_q] && u_lane.live_q[frame_g]) begin
        l_live_spacing : assert ($signed(kept_release_q[0] - kept_release_q[1]) >= 16);
      end
      if ((since_start_f[10:0] >= 11'd1) && (since_start_f[10:0] <= 11'd64)) begin
        l_open_f : assert (open_f_q == u_lane.live_q[frame_f_q]);
      end
      if (g_started_q) begin
        l_g_started :
        assert (((since_start_f[10:0] >= 11'd2031) || (since_start_f[10:0] == 11'd0))
                && u_lane.live_q[frame_g]
                && (g_release_q == kept_release_q[1]));
      end
      if (in_q) l_watch_frame : assert (frame_of(time_q) == frame_f_q);
      if (in_q && !started_q) begin
        l_watch_age : assert ((age != 0) && (age <= start_age(time_q)));
        if (age <= write_age(time_q)) begin
          l_watch_pending :
          assert (loaded_q && (last == time_q) && (32'(since_q) == age));
        end else begin
          l_watch_live :
          assert (u_lane.live_q[frame_f_q] && (kept_mark_q[0] == MARK_A)
                  && (kept_release_q[0] == time_q + TIME_W'(L_KB)));
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_front_watched : cover (start_f && in_q && !started_q && u_lane.start_valid);
    end
  end

endmodule
