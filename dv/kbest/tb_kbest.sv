// ============================================================================
// tb_kbest.sv : Unit testbench of the K-best search lanes
// ============================================================================

module tb_kbest;
  import sit_pkg::*;

`ifndef KB_DUT
`define KB_DUT sit_kbest
`endif

`ifdef KB_SMALL
  localparam sit_cfg_t CFG = SIT_CFG_SMALL;
`else
  localparam sit_cfg_t CFG = SIT_CFG_DEFAULT;
`endif

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned LANES = CFG.NUM_LANES;
  localparam int unsigned LOAD_W = $bits(sit_ctx_load_t);
  localparam int unsigned RES_W = $bits(sit_result_t);
  localparam int unsigned LABELS_W = $bits(sit_labels_t);
  localparam int unsigned MAX_VECTORS = 2048;
  localparam int unsigned MAX_RESETS = 8;
  localparam int unsigned DEPTH = 128;
  localparam int unsigned BUSY_WINDOW = 14;
  localparam int unsigned TAIL = 64;
  localparam int unsigned MAX_REPORTS = 12;
  localparam int unsigned LATE_LIMIT = 64;
  localparam int unsigned SCHEDULE_RESET = 9;

  string       dir;
  string       mode;
  string       got_path;
  int unsigned load_pct;
  int unsigned ready_pct;
  int unsigned resets;
  int unsigned watchdog;
  int unsigned spacing;
  int          ready_delay;
  logic        verbose;
  string       schedule_path;
  int unsigned schedule_cycle[MAX_VECTORS];
  int unsigned schedule_lane [MAX_VECTORS];
  int unsigned schedule_count;
  int unsigned schedule_next;
  int unsigned schedule_loads;
  int unsigned schedule_span;
  logic [31:0] offset;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                          clk;
  logic                          rst_n;
  logic        [     TIME_W-1:0] cycle_count;
  logic                          load_valid;
  logic        [  KB_LANE_W-1:0] load_lane;
  sit_ctx_load_t                 load;
  sit_labels_t [            1:0] labels;
  logic        [      LANES-1:0] lane_free;
  logic        [      LANES-1:0] res_valid;
  logic        [      LANES-1:0] res_ready;
  sit_result_t [      LANES-1:0] res;

  `KB_DUT #(
      .CFG   (CFG),
      .load_t(sit_ctx_load_t),
      .res_t (sit_result_t)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle_i     (cycle_count),
      .load_valid_i(load_valid),
      .load_lane_i (load_lane),
      .load_i      (load),
      .labels_i    (labels),
      .lane_free_o (lane_free),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready),
      .res_o       (res)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Vectors
  // ==========================================================================

  logic        [  LOAD_W-1:0] loads          [    MAX_VECTORS];
  logic        [   RES_W-1:0] expected       [4 * MAX_VECTORS];
  logic        [LABELS_W-1:0] label_words    [              2];
  int unsigned                num_vectors;
  int unsigned                field_errors;

  function automatic int open_file(input string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", dir, name);
    return fd;
  endfunction

  // One hex word a line; fields.txt repeats a few fields of each vector so
  // that a packing fault of the generator shows as such
  task automatic read_vectors();
    int fd;
    int unsigned count;
    int unsigned levels, k, soft_flag, t_slot;
    logic [PED_W-1:0] lambda;
    logic [LOAD_W-1:0] load_word;
    logic [RES_W-1:0] res_word;
    logic [LABELS_W-1:0] label_word;
    sit_ctx_load_t view;
    sit_result_t result_view;

    fd = open_file("loads.hex");
    num_vectors = 0;
    while (!$feof(fd) && num_vectors < MAX_VECTORS) begin
      if ($fscanf(fd, "%h\n", load_word) != 1) continue;
      loads[num_vectors] = load_word;
      num_vectors++;
    end
    $fclose(fd);

    fd = open_file("expect.hex");
    count = 0;
    while (!$feof(fd) && count < 4 * MAX_VECTORS) begin
      if ($fscanf(fd, "%h\n", res_word) != 1) continue;
      expected[count] = res_word;
      count++;
    end
    $fclose(fd);
    if (count != 4 * num_vectors) $fatal(1, "%0d results for %0d vectors", count, num_vectors);

    fd = open_file("labels.hex");
    count = 0;
    while (!$feof(fd) && count < 2) begin
      if ($fscanf(fd, "%h\n", label_word) != 1) continue;
      label_words[count] = label_word;
      count++;
    end
    $fclose(fd);
    if (count != 2) $fatal(1, "labels.hex holds %0d tables", count);

    fd = open_file("fields.txt");
    field_errors = 0;
    for (int unsigned v = 0; v < num_vectors; v++) begin
      if ($fscanf(fd, "%d %d %d %d %h\n", levels, k, soft_flag, t_slot, lambda) != 5) begin
        $fatal(1, "fields.txt ends at vector %0d", v);
      end
      view = sit_ctx_load_t'(loads[v]);
      result_view = sit_result_t'(expected[4*v]);
      if (view.n_levels != LEVEL_W'(levels) || view.kb_k != KB_K_W'(k)
          || view.soft_en != soft_flag[0] || view.tag.t_slot != t_slot
          || result_view.head.lambda_ml != lambda || result_view.head.tag != view.tag) begin
        field_errors++;
      end
    end
    $fclose(fd);
    if (field_errors != 0) $fatal(1, "%0d vectors whose packed fields differ", field_errors);
  endtask

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  int unsigned now;
  int unsigned next_vector;
  int unsigned checked;
  int unsigned lost;
  int unsigned mismatches;
  int unsigned valid_errors;
  int unsigned free_errors;
  int unsigned bench_errors;
  int unsigned missed;
  int unsigned reports;
  int unsigned beats_seen;
  int unsigned loads_done;
  int unsigned last_any_load;
  logic        done;
  logic        draining;
  int unsigned tail_cycles;
  int unsigned total_cycles;
  int          got_fd;

  // Pending results of a lane, oldest first
  int unsigned pend_vector[LANES][DEPTH];
  int unsigned pend_due   [LANES][DEPTH];
  int unsigned pend_head  [LANES];
  int unsigned pend_count [LANES];
  int unsigned beat_count [LANES];
  logic        offered    [LANES];
  logic        loaded_once[LANES];
  int unsigned last_load  [LANES];
  int unsigned min_gap    [LANES];
  int unsigned lane_loads [LANES];

  // Resets: vector count after which a reset falls, its delay and length
  int unsigned reset_after [MAX_RESETS];
  int unsigned reset_delay [MAX_RESETS];
  int unsigned reset_index;
  int unsigned reset_wait;
  int unsigned reset_hold;
  int unsigned reset_lost  [MAX_RESETS];
  logic        reset_armed;

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void report_mismatch(input int unsigned lane, input int unsigned vector,
                                          input sit_result_t got, input sit_result_t want);
    reports++;
    if (reports > MAX_REPORTS) return;
    $display("cycle %0d lane %0d: vector %0d beat %0d differs", now, lane, vector, want.beat);
    if (got.head.tag != want.head.tag) $display("  tag %h, expected %h", got.head.tag, want.head.tag);
    if (got.head.perm != want.head.perm) begin
      $display("  perm %h, expected %h", got.head.perm, want.head.perm);
    end
    if (got.head.ml_idx != want.head.ml_idx) begin
      $write("  ml_idx[15:0]");
      for (int l = LEVELS - 1; l >= 0; l--) $write(" %0d", got.head.ml_idx[l]);
      $write(", expected");
      for (int l = LEVELS - 1; l >= 0; l--) $write(" %0d", want.head.ml_idx[l]);
      $display("");
    end
    if (got.head.lambda_ml != want.head.lambda_ml) begin
      $display("  lambda_ml %0d, expected %0d", got.head.lambda_ml, want.head.lambda_ml);
    end
    if (got.head.passes != want.head.passes) $display("  passes %0d", got.head.passes);
    if ({got.head.erasure, got.head.no_leaf, got.head.chan_bad, got.head.late,
         got.head.deadline_stop, got.head.budget_stop} != 6'b0) begin
      $display("  flags erasure %0d no_leaf %0d chan_bad %0d late %0d deadline %0d budget %0d",
               got.head.erasure, got.head.no_leaf, got.head.chan_bad, got.head.late,
               got.head.deadline_stop, got.head.budget_stop);
    end
    if (got.beat != want.beat) $display("  beat %0d, expected %0d", got.beat, want.beat);
    for (int e = 0; e < BITS_PER_STR; e++) begin
      if (got.cbar[e] != want.cbar[e]) begin
        $display("  cbar[%0d] %0d, expected %0d", e, got.cbar[e], want.cbar[e]);
      end
    end
  endfunction

  // Drops every pending result, as a reset does
  function automatic void clear_lanes();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lost += pend_count[lane];
      if (reset_index < MAX_RESETS) reset_lost[reset_index] += pend_count[lane];
      pend_head[lane]   = 0;
      pend_count[lane]  = 0;
      beat_count[lane]  = 0;
      offered[lane]     = 1'b0;
      loaded_once[lane] = 1'b0;
    end
  endfunction

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir missing");
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("load_pct=%d", load_pct)) load_pct = 50;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 60;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("offset=%h", offset)) offset = 0;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 0;
    if (!$value$plusargs("ready_delay=%d", ready_delay)) ready_delay = -1;
    verbose = $test$plusargs("verbose");
    schedule_count = 0;
    schedule_next  = 0;
    if ($value$plusargs("schedule=%s", schedule_path)) begin
      int fd;
      int unsigned load_cycle, lane;
      fd = $fopen(schedule_path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", schedule_path);
      while (!$feof(fd) && schedule_count < MAX_VECTORS) begin
        if ($fscanf(fd, "%d %d\n", load_cycle, lane) != 2) continue;
        schedule_cycle[schedule_count] = load_cycle;
        schedule_lane[schedule_count]  = lane;
        schedule_count++;
      end
      $fclose(fd);
    end
    schedule_loads = 0;
    schedule_span  = 0;
    for (int unsigned e = 0; e < schedule_count; e++) begin
      if (schedule_lane[e] == SCHEDULE_RESET) schedule_span += schedule_cycle[e];
      else schedule_loads++;
    end
    if (schedule_count != 0) schedule_span += schedule_cycle[schedule_count-1];
    if (!$value$plusargs("got=%s", got_path)) got_path = "";
    if (resets > MAX_RESETS) $fatal(1, "at most %0d resets", MAX_RESETS);
    read_vectors();
    if (schedule_count != 0 && schedule_loads < num_vectors) num_vectors = schedule_loads;
    if (!$value$plusargs("watchdog=%d", watchdog)) begin
      watchdog = 4 * L_KB + (80 + spacing) * num_vectors + schedule_span;
    end
    got_fd = 0;
    if (got_path != "") got_fd = $fopen(got_path, "w");

    for (int unsigned r = 0; r < MAX_RESETS; r++) begin
      reset_after[r] = (r < resets) ? (num_vectors * (r + 1)) / (resets + 1) : MAX_VECTORS + 1;
      reset_delay[r] = L_KB - 250 + $urandom % 250;
      reset_lost[r]  = 0;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      pend_head[lane]   = 0;
      pend_count[lane]  = 0;
      beat_count[lane]  = 0;
      offered[lane]     = 1'b0;
      loaded_once[lane] = 1'b0;
      min_gap[lane]     = '1;
      lane_loads[lane]  = 0;
    end
    labels       = {label_words[1], label_words[0]};
    rst_n        = 1'b0;
    load_valid   = 1'b0;
    load_lane    = '0;
    load         = '0;
    res_ready    = '0;
    cycle_count  = '0;
    now          = 0;
    next_vector  = 0;
    checked      = 0;
    lost         = 0;
    mismatches   = 0;
    valid_errors = 0;
    free_errors  = 0;
    bench_errors = 0;
    missed       = 0;
    reports      = 0;
    beats_seen   = 0;
    loads_done   = 0;
    last_any_load = 0;
    done         = 1'b0;
    draining     = 1'b0;
    tail_cycles  = 0;
    total_cycles = 0;
    reset_index  = 0;
    reset_wait   = 0;
    reset_hold   = 0;
    reset_armed  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (!done) begin
      total_cycles++;
      if (total_cycles > watchdog) begin
        $display("watchdog: %0d of %0d vectors loaded, %0d checked, %0d lost after %0d cycles",
                 next_vector, num_vectors, checked, lost, total_cycles);
        done = 1'b1;
      end
    end

    if (!done && rst_n && reset_hold == 0) begin
      logic [LANES-1:0] free_rule;
      logic [LANES-1:0] choice;
      int unsigned free_count;
      int unsigned pick;
      logic fire;

      // Load of this cycle, then the free rule over cycles now-14 to now
      if (load_valid) begin
        int unsigned lane;
        lane = load_lane;
        if (lane >= LANES) begin
          bench_errors++;
        end else begin
          if (loaded_once[lane] && (now - last_load[lane] < min_gap[lane])) begin
            min_gap[lane] = now - last_load[lane];
          end
          loaded_once[lane] = 1'b1;
          last_load[lane] = now;
          lane_loads[lane]++;
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        free_rule[lane] = !(loaded_once[lane] && (now - last_load[lane] <= BUSY_WINDOW));
        if (lane_free[lane] != free_rule[lane]) begin
          free_errors++;
          if (free_errors <= MAX_REPORTS) begin
            $display("cycle %0d: lane_free_o[%0d] is %0d, rule gives %0d", now, lane,
                     lane_free[lane], free_rule[lane]);
          end
        end
      end

      // Result port of every lane against its pending results
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic want_valid;
        int unsigned slot;
        // The bench takes every offered result before the next one falls
        // due, so a result still pending then, or not yet offered LATE_LIMIT
        // cycles after its offer cycle, was not offered in time. It is
        // dropped, so that one late result does not fail every later one.
        while ((pend_count[lane] > 1 && now >= pend_due[lane][(pend_head[lane]+1)%DEPTH])
               || (pend_count[lane] != 0 && !offered[lane]
                   && now >= pend_due[lane][pend_head[lane]] + LATE_LIMIT)) begin
          missed++;
          if (missed <= MAX_REPORTS) begin
            $display("cycle %0d lane %0d: vector %0d due in cycle %0d dropped, not taken in time",
                     now, lane, pend_vector[lane][pend_head[lane]], pend_due[lane][pend_head[lane]]);
          end
          pend_head[lane]  = (pend_head[lane] + 1) % DEPTH;
          pend_count[lane]--;
          beat_count[lane] = 0;
          offered[lane]    = 1'b0;
        end
        want_valid = 1'b0;
        slot = pend_head[lane];
        if (pend_count[lane] != 0) want_valid = (now >= pend_due[lane][slot]);
        if (res_valid[lane] != want_valid) begin
          valid_errors++;
          if (valid_errors <= MAX_REPORTS) begin
            if (want_valid) begin
              $display("cycle %0d lane %0d: res_valid_o low, beat %0d of vector %0d due in cycle %0d",
                       now, lane, beat_count[lane], pend_vector[lane][slot], pend_due[lane][slot]);
            end else if (pend_count[lane] != 0) begin
              $display("cycle %0d lane %0d: res_valid_o high, next result (vector %0d) due in cycle %0d",
                       now, lane, pend_vector[lane][slot], pend_due[lane][slot]);
            end else begin
              $display("cycle %0d lane %0d: res_valid_o high with no result pending", now, lane);
            end
          end
        end
        if (res_valid[lane] && want_valid) begin
          int unsigned vector;
          vector = pend_vector[lane][slot];
          offered[lane] = 1'b1;
          if (res[lane] != sit_result_t'(expected[4*vector+beat_count[lane]])) begin
            mismatches++;
            report_mismatch(lane, vector, res[lane],
                            sit_result_t'(expected[4*vector+beat_count[lane]]));
          end
          if (res_ready[lane]) begin
            if (got_fd != 0) $fwrite(got_fd, "%0d %0d %h\n", vector, beat_count[lane], res[lane]);
            beats_seen++;
            beat_count[lane]++;
            if (beat_count[lane] == 4) begin
              beat_count[lane] = 0;
              offered[lane]    = 1'b0;
              pend_head[lane]  = (slot + 1) % DEPTH;
              pend_count[lane]--;
              checked++;
            end
          end
        end
      end

      // A load of this cycle is pending from now on
      if (load_valid && load_lane < LANES) begin
        int unsigned lane;
        lane = load_lane;
        if (pend_count[lane] == DEPTH) $fatal(1, "pending queue of lane %0d full", lane);
        pend_vector[lane][(pend_head[lane]+pend_count[lane])%DEPTH] = loads_done;
        pend_due[lane][(pend_head[lane]+pend_count[lane])%DEPTH]    = now + L_KB;
        pend_count[lane]++;
        if (verbose) $display("cycle %0d lane %0d: load of vector %0d", now, lane, loads_done);
        loads_done++;
        last_any_load = now;
      end

      // Next load, on a lane that the design calls free. Loads pause while a
      // reset is armed, so that only the last few vectors are in flight.
      fire = reset_armed && (reset_wait == 0);
      if (schedule_next < schedule_count && schedule_lane[schedule_next] == SCHEDULE_RESET
          && schedule_cycle[schedule_next] == now + 1) begin
        fire = 1'b1;
        schedule_next++;
      end
      choice = '0;
      free_count = 0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_free[lane]) free_count++;
      end
      if (schedule_count != 0) begin
        // Loads at the cycles of a schedule file, one line per load or reset
        if (!fire && next_vector < num_vectors && schedule_next < schedule_count
            && schedule_cycle[schedule_next] == now + 1) begin
          if (schedule_lane[schedule_next] < LANES && lane_free[schedule_lane[schedule_next]]) begin
            choice[schedule_lane[schedule_next]] = 1'b1;
          end else begin
            bench_errors++;
            $display("cycle %0d: the schedule loads lane %0d, which is not free", now + 1,
                     schedule_lane[schedule_next]);
            next_vector++;
          end
          schedule_next++;
        end
      end else if (next_vector < num_vectors && free_count != 0 && !reset_armed
          && (loads_done == 0 || now - last_any_load >= spacing)
          && (mode == "rate" || chance(load_pct))) begin
        pick = (mode == "rate") ? 0 : $urandom % free_count;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (lane_free[lane]) begin
            if (pick == 0) choice[lane] = 1'b1;
            pick--;
          end
        end
      end
      load_valid <= 1'b0;
      load       <= sit_ctx_load_t'(loads[$urandom%num_vectors]);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (choice[lane]) begin
          load_valid <= 1'b1;
          load_lane  <= KB_LANE_W'(lane);
          load       <= sit_ctx_load_t'(loads[next_vector]);
          next_vector++;
          if (next_vector == reset_after[reset_index]) begin
            reset_armed = 1'b1;
            reset_wait  = reset_delay[reset_index];
          end
        end
      end

      // Ready, random, and forced when the next result of the lane would
      // otherwise fall due before this one is taken
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic urgent;
        int unsigned left;
        int unsigned slot;
        urgent = 1'b0;
        slot = pend_head[lane];
        left = 4 - beat_count[lane];
        if (pend_count[lane] > 1 && pend_due[lane][(slot+1)%DEPTH] <= now + 1 + left + 1) begin
          urgent = 1'b1;
        end
        if (ready_delay >= 0) begin
          // Ready held low for a fixed time from each offer
          res_ready[lane] <= urgent || (pend_count[lane] != 0
              && now + 1 >= pend_due[lane][slot] + ready_delay);
        end else begin
          res_ready[lane] <= urgent || chance(ready_pct);
        end
      end

      // Reset with results in flight
      if (fire) begin
        rst_n       <= 1'b0;
        reset_hold  = (schedule_count != 0) ? 2 : 2 + $urandom % 4;
        if (verbose) $display("cycle %0d: reset low for %0d cycles", now + 1, reset_hold);
        reset_armed = 1'b0;
        clear_lanes();
        reset_index++;
      end else if (reset_armed) begin
        reset_wait--;
      end

      // End: every vector loaded and taken, then a quiet tail
      if (loads_done == num_vectors && !reset_armed) begin
        logic empty;
        empty = 1'b1;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (pend_count[lane] != 0) empty = 1'b0;
        end
        if (empty) draining = 1'b1;
      end
      if (draining) begin
        tail_cycles++;
        if (tail_cycles == TAIL) done = 1'b1;
      end

      now++;
      cycle_count <= offset + now;
    end else if (!done && reset_hold != 0) begin
      // In reset; the cycle counter restarts with the release
      reset_hold--;
      now = 0;
      cycle_count <= offset;
      for (int unsigned lane = 0; lane < LANES; lane++) res_ready[lane] <= chance(ready_pct);
      if (reset_hold == 0) rst_n <= 1'b1;
    end else if (!done) begin
      now = 0;
      cycle_count <= offset;
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  initial begin
    int unsigned errors;
    wait (done);
    @(posedge clk);
    if (got_fd != 0) $fclose(got_fd);
    errors = mismatches + valid_errors + free_errors + bench_errors + missed;
    for (int unsigned r = 0; r < resets; r++) begin
      if (reset_lost[r] == 0) begin
        $display("summary: reset %0d fell with no result in flight", r);
        errors++;
      end
    end
    if (checked + lost + missed != num_vectors) begin
      $display("summary: %0d vectors neither checked, lost nor missed",
               num_vectors - checked - lost - missed);
      errors++;
    end
    $display("summary: %0d vectors, %0d checked, %0d missed, %0d lost in %0d resets, %0d beats",
             num_vectors, checked, missed, lost, reset_index, beats_seen);
    $display("summary: %0d beats differ, %0d valid errors, %0d lane_free errors, %0d bench errors",
             mismatches, valid_errors, free_errors, bench_errors);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      $display("summary: lane %0d took %0d loads, closest two %0d cycles apart", lane,
               lane_loads[lane], min_gap[lane]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
