// ============================================================================
// tb_rot.sv : Unit testbench of the Q^H y rotation
// ============================================================================

module tb_rot;
  import sit_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned BANKS = 2;
  localparam int unsigned SUBCARRIERS = 1024;
  localparam int unsigned PAIRS = STREAMS / 2;
  localparam int unsigned WORDS = BANKS * SUBCARRIERS * PAIRS;
  localparam int unsigned MAX_VECTORS = 4096;
  localparam int unsigned OUT_DEPTH = 4;

  // Cycles from acceptance to the first offer and between acceptances, as
  // stated in the rotation section
  localparam int unsigned ACCEPT_TO_OFFER = 12;
  localparam int unsigned INTERVAL = ROT_INTERVAL;

  typedef logic [ANTENNAS-1:0][1:0][SAMPLE_W-1:0] samples_t;

  string       folder;
  string       mode;
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned watchdog;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       req_valid;
  logic                       req_ready;
  sit_vec_req_t               req;
  logic                       rd_en;
  logic                       rd_bank;
  logic        [    SC_W-1:0] rd_sc;
  logic        [         1:0] rd_pair;
  logic        [2*S_DATA_W-1:0] rd_data;
  logic                       rd_sc_valid;
  logic                       rsp_valid;
  logic                       rsp_ready;
  sit_rvec_t                  rsp;

  sit_rot #(
      .req_t(sit_vec_req_t),
      .rsp_t(sit_rvec_t)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_i           (req),
      .qh_rd_en_o      (rd_en),
      .qh_rd_bank_o    (rd_bank),
      .qh_rd_sc_o      (rd_sc),
      .qh_rd_row_o     (rd_pair),
      .qh_rd_data_i    (rd_data),
      .qh_rd_sc_valid_i(rd_sc_valid),
      .rsp_valid_o     (rsp_valid),
      .rsp_ready_i     (rsp_ready),
      .rsp_o           (rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Q^H memory, one cycle read
  // ==========================================================================

  logic [2*S_DATA_W-1:0] memory     [WORDS];
  logic                  sc_valid   [BANKS*SUBCARRIERS];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data     <= memory[(int'(rd_bank)*SUBCARRIERS+int'(rd_sc))*PAIRS+int'(rd_pair)];
      rd_sc_valid <= sc_valid[int'(rd_bank)*SUBCARRIERS+int'(rd_sc)];
    end else begin
      rd_data     <= 'x;
      rd_sc_valid <= 1'bx;
    end
  end

  // ==========================================================================
  // Vectors
  // ==========================================================================

  sit_vec_req_t              inputs      [MAX_VECTORS];
  sit_rvec_t                 expected    [MAX_VECTORS];
  int unsigned               num_vectors;

  task automatic load_vectors();
    int                          fd;
    int                          code;
    logic        [S_DATA_W-1:0]  y;
    logic        [         3:0]  bank;
    logic        [        11:0]  sc;
    logic        [         3:0]  bad;
    logic        [         3:0]  desc_slot;
    logic        [         3:0]  pool_sel;
    logic        [        15:0]  slot;
    logic        [        15:0]  sym;
    logic        [        31:0]  t_slot;
    logic        [    Z_W-1:0]  value       [2*STREAMS];
    logic        [         3:0]  out_bad;
    sit_vec_req_t                vec;
    sit_rvec_t                   result;

    $readmemh({folder, "/mem.hex"}, memory);
    $readmemh({folder, "/valid.hex"}, sc_valid);

    num_vectors = 0;
    fd = $fopen({folder, "/req.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/req.hex", folder);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h\n", y, bank, sc, bad, desc_slot, pool_sel,
                     slot, sym, t_slot);
      if (code != 9) break;
      vec               = '0;
      vec.y             = samples_t'(y);
      vec.tag.bank      = bank[0];
      vec.tag.vec_idx   = SC_W'(sc);
      vec.tag.chan_bad  = bad[0];
      vec.tag.desc_slot = desc_slot[0];
      vec.tag.pool_sel  = pool_sel[0];
      vec.tag.slot      = slot;
      vec.tag.sym_idx   = sym;
      vec.tag.t_slot    = t_slot;
      inputs[num_vectors] = vec;
      num_vectors++;
    end
    $fclose(fd);

    fd = $fopen({folder, "/rsp.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/rsp.hex", folder);
    for (int n = 0; n < num_vectors; n++) begin
      code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", value[0],
                     value[1], value[2], value[3], value[4], value[5], value[6], value[7],
                     value[8], value[9], value[10], value[11], value[12], value[13], value[14],
                     value[15], out_bad);
      if (code != 17) $fatal(1, "rsp.hex line %0d is short", n);
      result = '0;
      for (int k = 0; k < STREAMS; k++) begin
        result.ytilde[k][0] = value[2*k];
        result.ytilde[k][1] = value[2*k+1];
      end
      result.tag          = inputs[n].tag;
      result.tag.chan_bad = out_bad[0];
      expected[n]         = result;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  int unsigned cycle;
  int unsigned sent;
  int unsigned received;
  int unsigned mismatches;
  int unsigned timing_errors;
  int unsigned accept_cycle   [MAX_VECTORS];
  int unsigned last_accept;
  logic        any_accept;
  int unsigned last_transfer;
  logic        any_transfer;
  int unsigned offer_cycle;
  logic        offered;
  int unsigned first_accept;
  logic        done;
  int unsigned taken_count;
  int unsigned offered_count;

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void timing_error(input string text);
    timing_errors++;
    if (timing_errors <= 10) $display("timing: %s in cycle %0d", text, cycle);
  endfunction

  initial begin
    if (!$value$plusargs("dir=%s", folder)) $fatal(1, "+dir missing");
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 200000;
    load_vectors();

    rst_n         = 1'b0;
    req_valid     = 1'b0;
    req           = '0;
    rsp_ready     = 1'b0;
    cycle         = 0;
    sent          = 0;
    received      = 0;
    mismatches    = 0;
    timing_errors = 0;
    any_accept    = 1'b0;
    any_transfer  = 1'b0;
    offered       = 1'b0;
    done          = 1'b0;
    taken_count   = 0;
    offered_count = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  // Reads expected from the vectors accepted in the last four cycles
  function automatic logic read_due(output int unsigned index, output int unsigned pair);
    for (int n = int'(sent) - 1; (n >= 0) && (n >= int'(sent) - 2); n--) begin
      if ((cycle > accept_cycle[n]) && (cycle <= accept_cycle[n] + PAIRS)) begin
        index = n;
        pair  = cycle - accept_cycle[n] - 1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // First cycle the next result may be offered in
  function automatic int unsigned earliest_offer();
    int unsigned earliest;
    earliest = accept_cycle[received] + ACCEPT_TO_OFFER;
    if (any_transfer && (last_transfer + 1 > earliest)) earliest = last_transfer + 1;
    return earliest;
  endfunction

  always @(posedge clk) begin
    int unsigned index;
    int unsigned pair;
    int unsigned earliest;
    logic        ready_due;
    if (rst_n && !done) begin
      // Ready four cycles after the last acceptance while fewer than four
      // vectors are held
      ready_due = (!any_accept || (cycle >= last_accept + INTERVAL))
          && ((sent - received) < OUT_DEPTH);
      if (req_ready !== ready_due) timing_error($sformatf("req_ready is %b", req_ready));

      // Row pair reads of the last accepted vectors
      if (read_due(index, pair) && !inputs[index].tag.chan_bad) begin
        if (!(rd_en && (rd_bank == inputs[index].tag.bank)
              && (rd_sc == inputs[index].tag.vec_idx) && (rd_pair == 2'(pair)))) begin
          timing_error($sformatf("read of vector %0d pair %0d missing", index, pair));
        end
      end else if (rd_en) begin
        timing_error("read without a vector");
      end

      // Input transfer
      if (req_valid && req_ready) begin
        if (sent == 0) first_accept = cycle;
        accept_cycle[sent] = cycle;
        taken_count++;
        last_accept = cycle;
        any_accept = 1'b1;
        sent++;
      end

      // First offer of each result
      if (rsp_valid && !offered && (received < sent)) begin
        earliest = earliest_offer();
        if (cycle != earliest) begin
          timing_error($sformatf("vector %0d offered, expected in cycle %0d", received, earliest));
        end
        offered = 1'b1;
      end
      if (!rsp_valid && (received < sent) && (cycle == earliest_offer())) begin
        timing_error($sformatf("vector %0d not offered", received));
      end

      // Output transfer
      if (rsp_valid && rsp_ready) begin
        if (received >= sent) begin
          $display("result without a vector in cycle %0d", cycle);
          mismatches++;
        end else if (rsp !== expected[received]) begin
          mismatches++;
          if (mismatches <= 10) begin
            $display("vector %0d differs: got chan_bad %0d, expected %0d", received,
                     rsp.tag.chan_bad, expected[received].tag.chan_bad);
            for (int k = 0; k < STREAMS; k++) begin
              if (rsp.ytilde[k] !== expected[received].ytilde[k]) begin
                $display("  ytilde[%0d] got %h %h, expected %h %h", k, rsp.ytilde[k][0],
                         rsp.ytilde[k][1], expected[received].ytilde[k][0],
                         expected[received].ytilde[k][1]);
              end
            end
          end
        end
        received++;
        last_transfer = cycle;
        any_transfer = 1'b1;
        offered = 1'b0;
      end

      cycle++;
      if (received == num_vectors) begin
        done = 1'b1;
        finish_run();
      end else if (cycle > watchdog) begin
        $display("watchdog: %0d of %0d vectors after %0d cycles", received, num_vectors, cycle);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // Next input and output handshakes. A vector stays offered until the
  // clock edge that takes it.
  always @(negedge clk) begin
    if (rst_n && !done) begin
      if (!req_valid || (taken_count != offered_count)) begin
        offered_count = taken_count;
        if ((sent < num_vectors) && chance(valid_pct)) begin
          req_valid <= 1'b1;
          req       <= inputs[sent];
        end else begin
          req_valid <= 1'b0;
          req       <= 'x;
        end
      end
      rsp_ready <= chance(ready_pct);
    end
  end

  task automatic finish_run();
    int unsigned span;
    span = last_accept - first_accept;
    $display("%s: %0d vectors, %0d mismatches, %0d timing errors, %0d cycles between the first and last acceptance",
             mode, received, mismatches, timing_errors, span);
    if (mode == "throughput" && (span != INTERVAL * (num_vectors - 1))) begin
      $display("throughput: expected %0d cycles", INTERVAL * (num_vectors - 1));
      timing_errors++;
    end
    if ((mismatches == 0) && (timing_errors == 0)) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

endmodule
