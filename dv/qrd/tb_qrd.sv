// ============================================================================
// tb_qrd.sv : Unit testbench of the QR decomposition
// ============================================================================

module tb_qrd;
  import sit_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned REQ_W = $bits(sit_chan_req_t);
  localparam int unsigned RSP_W = $bits(sit_qrd_rsp_t);
  localparam int unsigned MAX_BEATS = 16384;
  localparam int unsigned MAX_RESULTS = 2048;

  // Cycle from the start of a matrix to its result, and from its last
  // column beat to the earliest start, as stated in the unit section. Wide
  // names the eight-column matrices of five to eight streams.
  localparam int unsigned START_TO_RESULT = 165;
  localparam int unsigned WIDE_START_TO_RESULT = 229;
  localparam int unsigned COL3_TO_START = 5;
  localparam int unsigned FRAME = 15;
  localparam int unsigned WIDE_FRAME = 16;

  string         req_path;
  string         rsp_path;
  string         got_path;
  string         mode;
  int unsigned   valid_pct;
  int unsigned   ready_pct;
  int unsigned   watchdog;
  int unsigned   throughput_limit;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic          clk;
  logic          rst_n;
  logic          req_valid;
  logic          req_ready;
  sit_chan_req_t req;
  logic          rsp_valid;
  logic          rsp_ready;
  sit_qrd_rsp_t  rsp;
  logic          busy;

  sit_qrd #(
      .req_t(sit_chan_req_t),
      .rsp_t(sit_qrd_rsp_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o      (rsp),
      .busy_o     (busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Vectors
  // ==========================================================================

  localparam int unsigned LINE_W = (REQ_W > RSP_W) ? REQ_W : RSP_W;

  string                   vector_paths[2];
  logic        [REQ_W-1:0] beats       [  MAX_BEATS];
  logic        [RSP_W-1:0] expected    [MAX_RESULTS];
  int unsigned             num_beats;
  int unsigned             num_results;

  // One hex word a line, the beats first, then the results
  task automatic load_vectors();
    int fd;
    logic [LINE_W-1:0] word;
    num_beats = 0;
    num_results = 0;
    foreach (vector_paths[file]) begin
      fd = $fopen(vector_paths[file], "r");
      if (fd == 0) $fatal(1, "cannot open %s", vector_paths[file]);
      while (!$feof(
          fd
      )) begin
        if ($fscanf(fd, "%h\n", word) != 1) continue;
        if (file == 0) begin
          beats[num_beats] = word[REQ_W-1:0];
          num_beats++;
        end else begin
          expected[num_results] = word[RSP_W-1:0];
          num_results++;
        end
      end
      $fclose(fd);
    end
  endtask

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  int unsigned cycle;
  int unsigned beat_idx;
  int unsigned result_idx;
  int unsigned mismatches;
  int unsigned timing_errors;
  int unsigned first_accept;
  int unsigned last_result;
  int unsigned col3_cycle;
  int unsigned hold_until;
  int unsigned expected_cycle;
  logic        expect_timed;
  int          got_fd;
  logic        done;
  int unsigned items_inside;

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic logic is_wide(input sit_chan_req_t beat);
    return beat.params.n_streams > STREAM_W'(NARROW_STREAMS);
  endfunction

  function automatic logic is_last_col(input sit_chan_req_t beat);
    return beat.col_idx == (is_wide(beat) ? 3'd7 : 3'd3);
  endfunction

  // Earliest start cycle u of an isolated matrix and its result cycle
  function automatic int unsigned isolated_result(input int unsigned col3, input logic wide);
    int unsigned u;
    u = col3 + COL3_TO_START;
    while (u % (wide ? 4 : 3) != 0) u++;
    return u + (wide ? WIDE_START_TO_RESULT : START_TO_RESULT);
  endfunction

  initial begin
    if (!$value$plusargs("req=%s", req_path)) $fatal(1, "+req missing");
    if (!$value$plusargs("rsp=%s", rsp_path)) $fatal(1, "+rsp missing");
    if (!$value$plusargs("got=%s", got_path)) got_path = "";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    if (!$value$plusargs("limit=%d", throughput_limit)) throughput_limit = 0;
    vector_paths = '{req_path, rsp_path};
    load_vectors();
    got_fd = 0;
    if (got_path != "") got_fd = $fopen(got_path, "w");

    rst_n         = 1'b0;
    req_valid     = 1'b0;
    req           = '0;
    rsp_ready     = 1'b0;
    cycle         = 0;
    beat_idx      = 0;
    result_idx    = 0;
    mismatches    = 0;
    timing_errors = 0;
    first_accept  = 0;
    last_result   = 0;
    hold_until    = 0;
    expect_timed  = 1'b0;
    done          = 1'b0;
    items_inside  = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !done) begin
      // Busy is high exactly while a matrix or token is inside, counted from
      // the cycle after its first beat to the cycle its result transfers
      if (busy != (items_inside != 0)) begin
        timing_errors++;
        $display("busy is %0d in cycle %0d with %0d items inside", busy, cycle, items_inside);
      end

      // Input transfer
      if (req_valid && req_ready) begin
        if (req.end_only || (req.col_idx == 3'd0)) items_inside++;
        if (beat_idx == 0) first_accept = cycle;
        if (!req.end_only && is_last_col(req)) begin
          col3_cycle = cycle;
          if (mode == "latency") begin
            expected_cycle = isolated_result(cycle, is_wide(req));
            expect_timed   = 1'b1;
          end
        end
        beat_idx++;
      end

      // Output transfer
      if (rsp_valid && rsp_ready) begin
        if (result_idx >= num_results) begin
          $error("unexpected result %0d", result_idx);
          mismatches++;
        end else if (rsp !== expected[result_idx]) begin
          mismatches++;
          if (mismatches <= 5) begin
            $display("result %0d differs:\n got %h\n exp %h", result_idx, rsp,
                     expected[result_idx]);
          end
        end
        if (got_fd != 0) $fwrite(got_fd, "%h\n", rsp);
        last_result = cycle;
        result_idx++;
        items_inside--;
      end

      // Exact result cycle of isolated matrices
      if (mode == "latency" && expect_timed && rsp_valid && !rsp.end_only) begin
        if (cycle != expected_cycle) begin
          timing_errors++;
          $display("result %0d offered in cycle %0d, expected %0d", result_idx, cycle,
                   expected_cycle);
        end
        expect_timed = 1'b0;
        hold_until   = cycle + 2 + ($urandom % FRAME);
      end

      // Next input beat
      if (!(req_valid && !req_ready)) begin
        logic go;
        go = (beat_idx < num_beats) && chance(valid_pct);
        if (mode == "latency" && (beat_idx < num_beats)) begin
          // One matrix at a time, released at a random frame offset
          sit_chan_req_t next_req;
          next_req = sit_chan_req_t'(beats[beat_idx]);
          if (next_req.end_only || (next_req.col_idx == 3'd0)) begin
            go = !busy && !expect_timed && (cycle >= hold_until);
          end else begin
            go = 1'b1;
          end
        end
        req_valid <= go;
        if (go) req <= sit_chan_req_t'(beats[beat_idx]);
        else req <= sit_chan_req_t'({REQ_W{1'bx}});
      end
      rsp_ready <= chance(ready_pct);

      if (result_idx == num_results && beat_idx == num_beats) done = 1'b1;
      if (cycle > watchdog) begin
        $display("watchdog: %0d of %0d beats, %0d of %0d results after %0d cycles", beat_idx,
                 num_beats, result_idx, num_results, cycle);
        done = 1'b1;
      end
      cycle++;
    end
  end

  // ==========================================================================
  // Timing rules of the unit section, predicted from the ports alone
  // ==========================================================================

  localparam int unsigned BUFFERS = 6;
  localparam int unsigned ORDER_ENTRIES = 8;
  localparam int unsigned RESULT_ENTRIES = 8;
  localparam int unsigned SLOTS = 5;
  localparam int unsigned WIDE_SLOTS = 4;
  localparam int unsigned SLOT_RELEASE = 105;
  localparam int unsigned WIDE_SLOT_RELEASE = 112;

  // First start of a matrix of the other width after the last start
  localparam int unsigned NARROW_TO_WIDE = 108;
  localparam int unsigned WIDE_TO_NARROW = 116;

  typedef struct {
    logic        token;
    logic        wide;
    int unsigned col3;
    int unsigned added;
  } order_item_t;

  order_item_t order_q         [         $];
  int unsigned offer_q         [         $];
  int unsigned buffer_release_q[         $];
  int unsigned buffers_taken;
  int unsigned slot_release    [     SLOTS];
  logic        slot_taken      [     SLOTS];
  int unsigned wide_release    [WIDE_SLOTS];
  logic        wide_taken      [WIDE_SLOTS];
  logic        started_any;
  logic        started_wide;
  int unsigned started_cycle;
  int unsigned rule_errors;
  int unsigned rule_cycle;

  function automatic void rule_error(input string signal, input logic got, input logic rule);
    rule_errors++;
    if (rule_errors <= 5) begin
      $display("cycle %0d: %s %0d, rule gives %0d", rule_cycle, signal, got, rule);
    end
  endfunction

  // Start of the head matrix, with its slot taken by the caller
  function automatic void start_head(input logic wide);
    offer_q.push_back(rule_cycle + (wide ? WIDE_START_TO_RESULT : START_TO_RESULT));
    buffer_release_q.push_back(rule_cycle + (wide ? WIDE_SLOT_RELEASE : SLOT_RELEASE));
    started_any   = 1'b1;
    started_wide  = wide;
    started_cycle = rule_cycle;
    void'(order_q.pop_front());
  endfunction

  initial begin
    buffers_taken = 0;
    rule_errors   = 0;
    rule_cycle    = 0;
    started_any   = 1'b0;
    started_wide  = 1'b0;
    started_cycle = 0;
    for (int s = 0; s < SLOTS; s++) slot_taken[s] = 1'b0;
    for (int s = 0; s < WIDE_SLOTS; s++) wide_taken[s] = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && !done) begin
      logic ready_rule;
      logic valid_rule;
      int unsigned slot;
      int unsigned wide_slot;
      logic narrow_taken;
      logic any_wide_taken;
      logic width_ok;
      order_item_t item;

      // Acceptance and offer from the counts at the start of the cycle
      if (req.end_only || is_last_col(req)) ready_rule = order_q.size() < ORDER_ENTRIES;
      else if (req.col_idx == 3'd0) ready_rule = buffers_taken < BUFFERS;
      else ready_rule = 1'b1;
      valid_rule = (offer_q.size() != 0) && (offer_q[0] <= rule_cycle);
      if (req_valid && (req_ready != ready_rule)) rule_error("req_ready", req_ready, ready_rule);
      if (rsp_valid != valid_rule) rule_error("rsp_valid", rsp_valid, valid_rule);

      // Start of the head matrix or entry of the head token
      slot = (rule_cycle % FRAME) / 3;
      wide_slot = (rule_cycle % WIDE_FRAME) / 4;
      narrow_taken = 1'b0;
      any_wide_taken = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_taken[s] && (rule_cycle > slot_release[s])) slot_taken[s] = 1'b0;
        if (slot_taken[s]) narrow_taken = 1'b1;
      end
      for (int s = 0; s < WIDE_SLOTS; s++) begin
        if (wide_taken[s] && (rule_cycle > wide_release[s])) wide_taken[s] = 1'b0;
        if (wide_taken[s]) any_wide_taken = 1'b1;
      end
      if ((order_q.size() != 0) && (order_q[0].added < rule_cycle)
          && (offer_q.size() < RESULT_ENTRIES)) begin
        // A width change waits for every slot of the other width and for the
        // feeder's last beat of that width
        width_ok = !started_any || (started_wide == order_q[0].wide)
            || (rule_cycle >= started_cycle + (started_wide ? WIDE_TO_NARROW : NARROW_TO_WIDE));
        if (order_q[0].token) begin
          offer_q.push_back(rule_cycle + 1);
          void'(order_q.pop_front());
        end else if (!order_q[0].wide && (rule_cycle % 3 == 0) && !slot_taken[slot]
                     && !any_wide_taken && width_ok
                     && (rule_cycle >= order_q[0].col3 + COL3_TO_START)) begin
          slot_taken[slot]   = 1'b1;
          slot_release[slot] = rule_cycle + SLOT_RELEASE;
          start_head(1'b0);
        end else if (order_q[0].wide && (rule_cycle % 4 == 0) && !wide_taken[wide_slot]
                     && !narrow_taken && width_ok
                     && (rule_cycle >= order_q[0].col3 + COL3_TO_START)) begin
          wide_taken[wide_slot]   = 1'b1;
          wide_release[wide_slot] = rule_cycle + WIDE_SLOT_RELEASE;
          start_head(1'b1);
        end
      end

      // Transfers and releases, counted from the next cycle
      if (rsp_valid && rsp_ready && (offer_q.size() != 0)) void'(offer_q.pop_front());
      if (req_valid && req_ready) begin
        if (!req.end_only && (req.col_idx == 3'd0)) buffers_taken++;
        if (req.end_only || is_last_col(req)) begin
          item.token = req.end_only;
          item.wide  = !req.end_only && is_wide(req);
          item.col3  = rule_cycle;
          item.added = rule_cycle;
          order_q.push_back(item);
        end
      end
      if ((buffer_release_q.size() != 0) && (buffer_release_q[0] == rule_cycle)) begin
        void'(buffer_release_q.pop_front());
        buffers_taken--;
      end
      rule_cycle++;
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  initial begin
    int unsigned span;
    wait (done);
    repeat (4) @(posedge clk);
    if (busy) begin
      $display("busy still high after the last result");
      timing_errors++;
    end
    if (got_fd != 0) $fclose(got_fd);
    span = last_result - first_accept + 1;
    $display("%s: %0d cycles against the timing rules", mode, rule_errors);
    timing_errors += rule_errors;
    $display("%s: %0d beats, %0d of %0d results, %0d mismatches, %0d timing errors", mode,
             beat_idx, result_idx, num_results, mismatches, timing_errors);
    $display("%s: first accept %0d, last result %0d, span %0d cycles", mode, first_accept,
             last_result, span);
    if (throughput_limit != 0 && span > throughput_limit) begin
      $display("%s: span above the limit of %0d cycles", mode, throughput_limit);
      timing_errors++;
    end
    if (mismatches == 0 && timing_errors == 0 && result_idx == num_results) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
