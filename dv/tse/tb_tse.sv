// ============================================================================
// tb_tse.sv : Tree search engine testbench against the C++ reference
// ============================================================================

`ifndef TSE_CONTEXTS
`define TSE_CONTEXTS 4
`endif

module tb_tse;
  import sit_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int LOAD_W = $bits(sit_ctx_load_t);
  localparam int HEAD_W = $bits(sit_res_head_t);
  localparam int LABELS_W = $bits(sit_labels_t);
  localparam int CBAR_W = RESULT_BEATS * BITS_PER_STR * PED_W;
  // Default build with the context count set by TSE_CONTEXTS
  function automatic sit_cfg_t tse_cfg();
    sit_cfg_t cfg;
    cfg = SIT_CFG_DEFAULT;
    cfg.NUM_CONTEXTS = `TSE_CONTEXTS;
    return cfg;
  endfunction

  localparam sit_cfg_t CFG = tse_cfg();
  localparam int CONTEXTS = CFG.NUM_CONTEXTS;
  localparam int WATCHDOG = 4_000_000;

  import "DPI-C" function void tse_init(
    input int seed,
    input int load_width,
    input int head_width,
    input int labels_width
  );
  import "DPI-C" function void tse_gen_labels(
    input int slot,
    output bit [LABELS_W-1:0] table_bits
  );
  import "DPI-C" function void tse_gen_load(
    input int mode,
    input int soft_percent,
    input int target_percent,
    input int deep_percent,
    output int actual_mode,
    output bit [LOAD_W-1:0] load,
    output int deadline_offset,
    output int budget_offset,
    output int target
  );
  import "DPI-C" function void tse_expect(
    input bit [LOAD_W-1:0] load,
    input int mode,
    input int target,
    input int ctx,
    input int t_load,
    inout int t_deadline,
    inout int t_budget,
    output bit [HEAD_W-1:0] head,
    output bit [CBAR_W-1:0] cbar,
    output int t_end,
    output int t_first_leaf,
    output int t_switch
  );
  import "DPI-C" function void tse_restop(
    input bit [LOAD_W-1:0] load,
    input int mode,
    input int ctx,
    input int t_load,
    input int t_deadline,
    input int t_budget,
    output bit [HEAD_W-1:0] head,
    output bit [CBAR_W-1:0] cbar,
    output int t_end,
    output int t_first_leaf,
    output int t_switch
  );
  import "DPI-C" function void tse_yield_stats(
    output int stops_budget,
    output int stops_deadline,
    output int stops_cap,
    output int natural,
    output int checked
  );
  import "DPI-C" function void tse_exhaustive_stats(
    output int checked,
    output int soft_checked,
    output int failed
  );

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  logic          [  TIME_W-1:0] cycle;
  logic                         load_valid;
  logic          [         1:0] load_ctx;
  sit_ctx_load_t                load;
  sit_labels_t   [         1:0] labels;
  sit_stop_t     [CONTEXTS-1:0] stop;
  logic          [CONTEXTS-1:0] ctx_free;
  logic                         pass_valid;
  logic          [         1:0] pass_ctx;
  logic          [CONTEXTS-1:0] first_leaf;
  logic                         yield_valid;
  logic          [         1:0] yield_ctx;
  logic                         res_valid;
  logic                         res_ready;
  sit_result_t                  res;

  sit_tse #(
      .CFG   (CFG),
      .load_t(sit_ctx_load_t),
      .res_t (sit_result_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle_i      (cycle),
      .load_valid_i (load_valid),
      .load_ctx_i   (load_ctx),
      .load_i       (load),
      .labels_i     (labels),
      .stop_i       (stop),
      .ctx_free_o   (ctx_free),
      .pass_valid_o (pass_valid),
      .pass_ctx_o   (pass_ctx),
      .first_leaf_o (first_leaf),
      .yield_valid_o(yield_valid),
      .yield_ctx_o  (yield_ctx),
      .res_valid_o  (res_valid),
      .res_ready_i  (res_ready),
      .res_o        (res)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Expected state per context
  // ==========================================================================

  int                                                            seed;
  int                                                            mode;
  int                                                            soft_percent;
  int                                                            target_percent;
  int                                                            deep_percent;
  int                                                            deep_right;
  int                                                            deep_wrong;
  int                                                            label_percent;
  int                                                            label_changes;
  int                                                            stray_rate;
  int                                                            stray_pulses;
  int                                                            count_soft;
  int                                                            loads_total;
  int                                                            ready_percent;
  int                                                            load_percent;
  int                                                            passed;
  int                                                            failed;
  int                                                            loads_done;
  int                                                            results_done;
  int                                                            errors_shown;
  int                                                            reset_at;
  int                                                            abandoned;
  int                                                            total_cycles;
  int                                                            count_no_leaf;
  int                                                            count_deadline;
  int                                                            count_budget;
  longint                                                        pass_sum;
  int                                                            pass_max;
  int                                                            hard_right;
  int                                                            hard_wrong;
  int                                                            soft_right;
  int                                                            soft_wrong;
  int                                                            yield_rate;
  int                                                            yield_high;
  int                                                            yield_seen;
  int                                                            yield_wrong;
  int                                                            yields_sent;
  int                                                            yields_with_deadline;

  bit                                                            busy                 [CONTEXTS];
  int                                                            t_load               [CONTEXTS];
  int                                                            t_deadline           [CONTEXTS];
  int                                                            t_budget             [CONTEXTS];
  int                                                            t_end                [CONTEXTS];
  int                                                            t_first_leaf         [CONTEXTS];
  int                                                            t_switch             [CONTEXTS];
  int                                                            load_mode_of         [CONTEXTS];
  bit            [      LOAD_W-1:0]                              load_of              [CONTEXTS];
  int                                                            t_free               [CONTEXTS];
  int                                                            pass_count           [CONTEXTS];
  int                                                            leaf_pulses          [CONTEXTS];
  bit                                                            offered              [CONTEXTS];
  bit                                                            soft_load            [CONTEXTS];
  bit                                                            deep_load            [CONTEXTS];
  bit                                                            load_failed          [CONTEXTS];
  sit_res_head_t                                                 expected_head        [CONTEXTS];
  logic          [RESULT_BEATS-1:0][BITS_PER_STR-1:0][PED_W-1:0] expected_cbar        [CONTEXTS];

  int                                                            out_ctx;
  int                                                            out_beat;
  sit_res_head_t                                                 out_head;
  logic          [            15:0]                              next_slot;

  function automatic void fail(input string message);
    failed++;
    if (errors_shown < 20) $display("tse: cycle %0d: %s", cycle, message);
    errors_shown++;
  endfunction

  // Marks the load of a context as failed, for the tally by search mode
  function automatic void blame(input int c);
    if (c >= 0 && c < CONTEXTS) load_failed[c] = 1'b1;
  endfunction

  function automatic bit slot_before(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] diff;
    diff = a - b;
    return diff[15];
  endfunction

  // Oldest of the flagged contexts as the result port orders them: pairs
  // first, lower context on a tie. -1 when none is flagged.
  function automatic int oldest_of(input bit flagged[4]);
    int low;
    int high;
    low = (flagged[0] &&
           (!flagged[1] || !slot_before(expected_head[1].tag.slot, expected_head[0].tag.slot))) ?
        0 : 1;
    high = (flagged[2] &&
            (!flagged[3] || !slot_before(expected_head[3].tag.slot, expected_head[2].tag.slot))) ?
        2 : 3;
    if (!flagged[low] && !flagged[high]) return -1;
    if (flagged[low] && (!flagged[high] || !slot_before(
            expected_head[high].tag.slot, expected_head[low].tag.slot
        )))
      return low;
    return high;
  endfunction

  // Oldest busy context, which owns the idle port
  function automatic int expected_choice();
    bit waiting[4];
    for (int c = 0; c < 4; c++) waiting[c] = (c < CONTEXTS) && busy[c] && !offered[c];
    return oldest_of(waiting);
  endfunction

  // Oldest busy context, offered or not
  function automatic int oldest_busy(input int now);
    bit held[4];
    for (int c = 0; c < 4; c++) held[c] = (c < CONTEXTS) && busy[c] && (now > t_load[c]);
    return oldest_of(held);
  endfunction

  // The switch pass sets phase 2 at the end of its slot cycle, and the search
  // counts as ended from the cycle after its last slot cycle
  function automatic bit yield_expected(input int c, input int now);
    bit pulsed;
    if (c < 0 || !soft_load[c] || t_switch[c] < 0) return 1'b0;
    pulsed = (t_deadline[c] >= 0 && t_deadline[c] < now) || (t_budget[c] >= 0 && t_budget[c] < now);
    return (now > t_switch[c]) && (now <= t_end[c]) && !pulsed;
  endfunction

  // Expected result again for the new stop times of a context
  task automatic restop(input int c, input int deadline_at, input int budget_at);
    bit [HEAD_W-1:0] head_bits;
    bit [CBAR_W-1:0] cbar_bits;
    int              switch_at;
    tse_restop(load_of[c], load_mode_of[c], c, t_load[c], deadline_at, budget_at, head_bits,
               cbar_bits, t_end[c], t_first_leaf[c], switch_at);
    if (switch_at != t_switch[c]) begin
      blame(c);
      fail($sformatf(
           "context %0d: switch moved from %0d to %0d by a later stop", c, t_switch[c], switch_at));
    end
    t_deadline[c]    = deadline_at;
    t_budget[c]      = budget_at;
    expected_head[c] = sit_res_head_t'(head_bits);
    expected_cbar[c] = cbar_bits;
  endtask

  // ==========================================================================
  // Stimulus and checks, once per cycle at the falling edge
  // ==========================================================================

  task automatic step(input int now);
    bit              fire;
    int              choice;
    int              deadline_offset;
    int              budget_offset;
    bit [LOAD_W-1:0] load_bits;
    bit [HEAD_W-1:0] head_bits;
    bit [CBAR_W-1:0] cbar_bits;
    int              candidate;
    int              load_mode;
    int              target;
    int              deadline_at;
    int              budget_at;
    int              oldest;
    bit              yield_now;

    // Yield offer of the oldest busy context, compared in every cycle
    oldest    = oldest_busy(now);
    yield_now = yield_expected(oldest, now);
    yield_high += int'(yield_now);
    yield_seen += int'(yield_valid === 1'b1);
    if ((yield_valid !== yield_now) || (yield_now && (int'(yield_ctx) != oldest))) begin
      yield_wrong++;
      blame(oldest);
      fail($sformatf(
           "yield valid %b context %0d, expected %0d context %0d",
           yield_valid,
           yield_ctx,
           yield_now,
           oldest
           ));
    end

    // Yield as the dispatcher gives it, a budget pulse in the next cycle.
    // Some also meet the deadline pulse of the context, in the cycle of the
    // yield, of the budget pulse or the one after.
    if (yield_now && ($urandom_range(999) < yield_rate)) begin
      int deadline_new;
      int budget_new;
      int shift;
      deadline_new = t_deadline[oldest];
      budget_new   = now + 1;
      if (t_budget[oldest] >= 0 && t_budget[oldest] < budget_new) budget_new = t_budget[oldest];
      if ($urandom_range(3) == 0) begin
        shift = $urandom_range(2);
        if (deadline_new < 0 || deadline_new > now + shift) deadline_new = now + shift;
        yields_with_deadline++;
      end
      restop(oldest, deadline_new, budget_new);
      yields_sent++;
    end

    // Result handshake
    res_ready = ($urandom_range(99) < ready_percent);
    fire      = res_valid && res_ready;

    // An idle port offers the oldest busy context exactly once it has ended
    if (out_ctx < 0) begin
      choice = expected_choice();
      if (res_valid != ((choice >= 0) && (t_end[choice] < now))) begin
        blame(choice);
        fail($sformatf(
             "result valid %0d, oldest context %0d ended at %0d",
             res_valid,
             choice,
             (choice >= 0) ? t_end[choice] : -1
             ));
      end
    end

    if (res_valid && (out_ctx < 0)) begin
      // New result offered
      for (int c = 0; c < CONTEXTS; c++) begin
        if (busy[c] && !offered[c] && (expected_head[c].tag.slot == res.head.tag.slot)) out_ctx = c;
      end
      if (out_ctx < 0) begin
        fail("result offered for no waiting context");
        out_ctx = 0;
      end else if (choice != out_ctx) begin
        blame(out_ctx);
        blame(choice);
        fail($sformatf("result of context %0d offered, expected context %0d", out_ctx, choice));
      end
      offered[out_ctx] = 1'b1;
      out_beat = 0;
      out_head = res.head;
    end

    // The four beats follow without a gap
    if (!res_valid && (out_ctx >= 0)) begin
      blame(out_ctx);
      fail($sformatf("result valid dropped before beat %0d", out_beat));
    end

    if (res_valid) begin
      if ((res.beat != 2'(out_beat)) || (res.head != out_head) ||
          (res.cbar != expected_cbar[out_ctx][out_beat]))
        blame(out_ctx);
      if (res.beat != 2'(out_beat)) fail($sformatf("beat %0d, expected %0d", res.beat, out_beat));
      if (res.head != out_head) fail("head changed between beats");
      if (res.cbar != expected_cbar[out_ctx][out_beat]) begin
        fail($sformatf(
             "context %0d slot %0d beat %0d cbar mismatch", out_ctx, res.head.tag.slot, out_beat));
        if (errors_shown <= 20) begin
          for (int b = 0; b < BITS_PER_STR; b++) begin
            if (res.cbar[b] != expected_cbar[out_ctx][out_beat][b]) begin
              $display("  entry %0d got %0d expected %0d", b, res.cbar[b],
                       expected_cbar[out_ctx][out_beat][b]);
            end
          end
        end
      end
    end

    if (fire) begin
      if (out_beat == 3) begin
        if ((res.head == expected_head[out_ctx]) &&
            (pass_count[out_ctx] == int'(res.head.passes))) begin
          passed++;
        end else begin
          blame(out_ctx);
          fail($sformatf(
               "context %0d slot %0d result mismatch (soft %0d)",
               out_ctx,
               res.head.tag.slot,
               soft_load[out_ctx]
               ));
          if (errors_shown <= 20) begin
            $display("  got      ml %h lambda %0d passes %0d (counted %0d) nl %0d ds %0d bs %0d",
                     res.head.ml_idx, res.head.lambda_ml, res.head.passes, pass_count[out_ctx],
                     res.head.no_leaf, res.head.deadline_stop, res.head.budget_stop);
            $display("  expected ml %h lambda %0d passes %0d nl %0d ds %0d bs %0d",
                     expected_head[out_ctx].ml_idx, expected_head[out_ctx].lambda_ml,
                     expected_head[out_ctx].passes, expected_head[out_ctx].no_leaf,
                     expected_head[out_ctx].deadline_stop, expected_head[out_ctx].budget_stop);
            $display("  load at %0d, deadline %0d, budget %0d, end %0d", t_load[out_ctx],
                     t_deadline[out_ctx], t_budget[out_ctx], t_end[out_ctx]);
          end
        end
        count_no_leaf += int'(res.head.no_leaf);
        count_soft += int'(soft_load[out_ctx]);
        count_deadline += int'(res.head.deadline_stop);
        count_budget += int'(res.head.budget_stop);
        pass_sum += longint'(res.head.passes);
        if (int'(res.head.passes) > pass_max) pass_max = int'(res.head.passes);
        if (leaf_pulses[out_ctx] != (expected_head[out_ctx].no_leaf ? 0 : 1)) begin
          blame(out_ctx);
          fail($sformatf("context %0d: %0d first-leaf pulses", out_ctx, leaf_pulses[out_ctx]));
        end
        if (soft_load[out_ctx]) begin
          if (load_failed[out_ctx]) soft_wrong++;
          else soft_right++;
        end else begin
          if (load_failed[out_ctx]) hard_wrong++;
          else hard_right++;
        end
        if (deep_load[out_ctx]) begin
          if (load_failed[out_ctx]) deep_wrong++;
          else deep_right++;
        end
        busy[out_ctx]    = 1'b0;
        offered[out_ctx] = 1'b0;
        t_free[out_ctx]  = now + 1;
        results_done++;
        out_ctx = -1;
      end else begin
        out_beat++;
      end
    end

    // Passes and first leaves
    if (pass_valid) begin
      if (int'(pass_ctx) != (now & 3)) fail("pass outside its context slot");
      else if (!busy[pass_ctx] || now <= t_load[pass_ctx] || now >= t_end[pass_ctx]) begin
        blame(int'(pass_ctx));
        fail($sformatf("unexpected pass of context %0d", pass_ctx));
      end else pass_count[pass_ctx]++;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (first_leaf[c]) begin
        leaf_pulses[c]++;
        if (!busy[c] || t_first_leaf[c] != now) begin
          blame(c);
          fail($sformatf("first-leaf pulse of context %0d, expected at %0d", c, t_first_leaf[c]));
        end
      end
    end

    // Context free flags
    for (int c = 0; c < CONTEXTS; c++) begin
      bit expect_free;
      expect_free = !busy[c] || (now == t_load[c]);
      if (!busy[c] && now < t_free[c]) expect_free = 1'b0;
      if (ctx_free[c] != expect_free) begin
        blame(c);
        fail($sformatf("ctx_free[%0d] is %0d, expected %0d", c, ctx_free[c], expect_free));
      end
    end

    // Stop pulses. Stray pulses go to contexts that are idle, in their load
    // cycle or past the end of their search, where none may take effect.
    for (int c = 0; c < CONTEXTS; c++) begin
      bit stray_time;
      stray_time = !busy[c] || (now >= t_end[c]);
      stop[c].deadline = (busy[c] && (t_deadline[c] == now)) ||
          (stray_time && ($urandom_range(999) < stray_rate));
      stop[c].budget = (busy[c] && (t_budget[c] == now)) ||
          (stray_time && ($urandom_range(999) < stray_rate));
      stray_pulses += int'(stray_time && (stop[c] != '0));
    end

    // New label tables for a slot that no busy context reads
    if ($urandom_range(999) < label_percent) begin
      bit in_use;
      int table_slot;
      table_slot = $urandom_range(1);
      in_use = 1'b0;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (busy[c] && (expected_head[c].tag.desc_slot == 1'(table_slot))) in_use = 1'b1;
      end
      if (!in_use) begin
        bit [LABELS_W-1:0] table_bits;
        tse_gen_labels(table_slot, table_bits);
        labels[table_slot] = sit_labels_t'(table_bits);
        label_changes++;
      end
    end

    // Load of a free context
    load_valid = 1'b0;
    if (loads_done < loads_total && $urandom_range(99) < load_percent) begin
      candidate = $urandom_range(CONTEXTS - 1);
      if (!busy[candidate] && ctx_free[candidate]) begin
        tse_gen_load(mode, soft_percent, target_percent, deep_percent, load_mode, load_bits,
                     deadline_offset, budget_offset, target);
        load                   = sit_ctx_load_t'(load_bits);
        load.tag.slot          = next_slot;
        next_slot              = next_slot + 16'($urandom_range(1, 3));
        load_bits              = LOAD_W'(load);
        load_valid             = 1'b1;
        load_ctx               = 2'(candidate);
        busy[candidate]        = 1'b1;
        offered[candidate]     = 1'b0;
        t_load[candidate]      = now;
        deadline_at            = deadline_offset < 0 ? -1 : now + deadline_offset;
        budget_at              = budget_offset < 0 ? -1 : now + budget_offset;
        pass_count[candidate]  = 0;
        leaf_pulses[candidate] = 0;
        load_failed[candidate] = 1'b0;
        tse_expect(load_bits, load_mode, target, candidate, now, deadline_at, budget_at, head_bits,
                   cbar_bits, t_end[candidate], t_first_leaf[candidate], t_switch[candidate]);
        load_of[candidate]       = load_bits;
        load_mode_of[candidate]  = load_mode;
        t_deadline[candidate]    = deadline_at;
        t_budget[candidate]      = budget_at;
        expected_head[candidate] = sit_res_head_t'(head_bits);
        expected_cbar[candidate] = cbar_bits;
        soft_load[candidate]     = load.soft_en;
        deep_load[candidate]     = load.n_levels > LEVEL_W'(NARROW_LEVELS);
        loads_done++;
      end
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int checked;
    int soft_checked;
    int exhaustive_failed;
    int yield_budget;
    int yield_deadline;
    int yield_cap;
    int yield_natural;
    int yield_checked;
    bit [LABELS_W-1:0] table_bits;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode)) mode = -1;
    if (!$value$plusargs("loads=%d", loads_total)) loads_total = 200;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("rate=%d", load_percent)) load_percent = 30;
    if (!$value$plusargs("soft=%d", soft_percent)) soft_percent = 0;
    if (!$value$plusargs("target=%d", target_percent)) target_percent = 0;
    if (!$value$plusargs("relabel=%d", label_percent)) label_percent = 5;
    if (!$value$plusargs("stray=%d", stray_rate)) stray_rate = 0;
    if (!$value$plusargs("yield=%d", yield_rate)) yield_rate = 0;
    if (!$value$plusargs("deep=%d", deep_percent)) deep_percent = 0;
    yield_high = 0;
    yield_seen = 0;
    yield_wrong = 0;
    yields_sent = 0;
    yields_with_deadline = 0;
    stray_pulses = 0;
    void'($urandom(seed));
    tse_init(seed, LOAD_W, HEAD_W, LABELS_W);
    for (int slot = 0; slot < 2; slot++) begin
      tse_gen_labels(slot, table_bits);
      labels[slot] = sit_labels_t'(table_bits);
    end
    label_changes = 0;
    count_soft = 0;

    passed = 0;
    failed = 0;
    loads_done = 0;
    results_done = 0;
    errors_shown = 0;
    abandoned = 0;
    total_cycles = 0;
    count_no_leaf = 0;
    count_deadline = 0;
    count_budget = 0;
    pass_sum = 0;
    pass_max = 0;
    hard_right = 0;
    hard_wrong = 0;
    soft_right = 0;
    soft_wrong = 0;
    deep_right = 0;
    deep_wrong = 0;
    out_ctx = -1;
    out_beat = 0;
    next_slot = 16'hFFC0;
    for (int c = 0; c < CONTEXTS; c++) begin
      busy[c]    = 1'b0;
      offered[c] = 1'b0;
      load_failed[c] = 1'b0;
      t_free[c]  = 0;
      t_end[c]   = 0;
      t_load[c]  = -10;
      t_deadline[c] = -1;
      t_budget[c] = -1;
      t_switch[c] = -1;
      soft_load[c] = 1'b0;
      deep_load[c] = 1'b0;
    end
    load_valid = 1'b0;
    load_ctx   = '0;
    load       = '0;
    stop       = '0;
    res_ready  = 1'b0;
    cycle      = '0;
    rst_n      = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    forever begin
      @(negedge clk);

      // Reset with searches in flight, which are abandoned
      if (reset_at >= 0 && int'(cycle) == reset_at) begin
        reset_at = -1;
        for (int c = 0; c < CONTEXTS; c++) begin
          if (busy[c]) abandoned++;
          busy[c]    = 1'b0;
          offered[c] = 1'b0;
          t_free[c]  = 0;
        end
        out_ctx    = -1;
        load_valid = 1'b0;
        stop       = '0;
        res_ready  = 1'b0;
        rst_n      = 1'b0;
        @(negedge clk);
        if (res_valid || pass_valid || yield_valid || (ctx_free != '1) || (first_leaf != '0)) begin
          fail("outputs not idle in reset");
        end
        @(posedge clk);
        #1 rst_n = 1'b1;
        cycle = '0;
        continue;
      end

      step(int'(cycle));
      @(posedge clk);
      #1 cycle = cycle + 1;
      total_cycles++;
      if (loads_done == loads_total && results_done + abandoned == loads_total) break;
      if (total_cycles > WATCHDOG) begin
        fail("cycle watchdog expired");
        break;
      end
    end

    tse_yield_stats(yield_budget, yield_deadline, yield_cap, yield_natural, yield_checked);
    tse_exhaustive_stats(checked, soft_checked, exhaustive_failed);
    passed += checked - exhaustive_failed;
    failed += exhaustive_failed;
    $display(
        "tse: seed %0d mode %0d soft %0d%%: %0d results (%0d soft), %0d abandoned at reset, %0d exhaustive checks (%0d soft), %0d label changes, %0d stray stops, %0d cycles",
        seed, mode, soft_percent, results_done, count_soft, abandoned, checked, soft_checked,
        label_changes, stray_pulses, total_cycles);
    $display("tse: passes mean %0d max %0d, deadline stops %0d, budget stops %0d, no leaf %0d",
             results_done > 0 ? pass_sum / results_done : 0, pass_max, count_deadline,
             count_budget, count_no_leaf);
    $display(
        "tse: results of hard loads %0d right and %0d wrong, of soft loads %0d right and %0d wrong, of loads above eight levels %0d right and %0d wrong",
        hard_right, hard_wrong, soft_right, soft_wrong, deep_right, deep_wrong);
    $display(
        "tse: yield offered in %0d cycles (seen %0d, %0d cycles wrong), %0d yields (%0d with a deadline beside), ending %0d by budget, %0d by deadline, %0d at the cap, %0d naturally, %0d leaves against exhaustive ML",
        yield_high, yield_seen, yield_wrong, yields_sent, yields_with_deadline, yield_budget,
        yield_deadline, yield_cap, yield_natural, yield_checked);
    $display("tse: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
