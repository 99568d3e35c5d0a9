// ============================================================================
// sit_qrd.sv : Sorted MMSE QR decomposition, interleaved matrices
// ============================================================================

module sit_qrd
  import sit_pkg::*;
#(
    parameter type req_t = sit_chan_req_t,
    parameter type rsp_t = sit_qrd_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,
    output logic rsp_valid_o,
    input  logic rsp_ready_i,
    output rsp_t rsp_o,
    output logic busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NUM_SLOTS = 5;
  localparam int unsigned WIDE_SLOTS = 4;
  localparam int unsigned NUM_BUF = 6;
  localparam int unsigned NUM_RES = 8;
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ROWS = ANTENNAS;
  localparam int unsigned LAST_ROW = ROWS - 1;
  localparam int unsigned LANES = NARROW_STREAMS;

  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOTS);
  localparam int unsigned WIDE_IDX_W = $clog2(WIDE_SLOTS);
  localparam int unsigned BUF_IDX_W = $clog2(NUM_BUF);
  localparam int unsigned RES_IDX_W = $clog2(NUM_RES);
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned COL_W = $clog2(STREAMS);

  // Arrays indexed by a slot or buffer number get a power-of-two size so that
  // no index can fall off the end. The spare entries are never written.
  localparam int unsigned SLOT_ENTRIES = 1 << SLOT_IDX_W;
  localparam int unsigned BUF_ENTRIES = 1 << BUF_IDX_W;

  localparam int unsigned LANE_W = 24;
  localparam int unsigned DIAG_W = 23;

  // Beats per row: R columns and Q^H columns in groups of four lanes
  localparam logic [1:0] NARROW_LAST_PHASE = 2'd2;
  localparam logic [1:0] WIDE_LAST_PHASE = 2'd3;

  localparam logic signed [LANE_W-1:0] LANE_ONE = LANE_W'(1 << 16);

  typedef struct packed {
    logic                  wide;
    logic [SLOT_IDX_W-1:0] ctx;
    logic [RES_IDX_W-1:0]  res;
    logic [ROW_IDX_W-1:0]  row;
    logic [STREAM_W-1:0]   n_streams;
    logic [3:0]            n_antennas;
  } row_tag_t;

  typedef struct packed {
    logic                 token;
    logic [BUF_IDX_W-1:0] buf_idx;
    logic [SC_W-1:0]      subcarrier;
    logic                 bank;
    logic                 upload_last;
  } order_t;

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic [LANES-1:0][1:0][LANE_W-1:0] group_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [QH_W-1:0] round_qh(input lane_t value);
    logic signed [LANE_W-2:0] rounded;
    rounded = (LANE_W - 1)'((25'(value) + 25'sd2) >>> 2);
    if (rounded > (LANE_W - 1)'(2 ** (QH_W - 1) - 1)) return {1'b0, {(QH_W - 1) {1'b1}}};
    if (rounded < -(LANE_W - 1)'(2 ** (QH_W - 1))) return {1'b1, {(QH_W - 1) {1'b0}}};
    return rounded[QH_W-1:0];
  endfunction

  function automatic logic [R_W-1:0] round_r(input lane_t value);
    logic signed [LANE_W-2:0] rounded;
    rounded = (LANE_W - 1)'((25'(value) + 25'sd2) >>> 2);
    if (rounded > (LANE_W - 1)'(2 ** (R_W - 1) - 1)) return {1'b0, {(R_W - 1) {1'b1}}};
    if (rounded < -(LANE_W - 1)'(2 ** (R_W - 1))) return {1'b1, {(R_W - 1) {1'b0}}};
    return rounded[R_W-1:0];
  endfunction

  function automatic logic [R_W-1:0] round_diag(input logic [DIAG_W-1:0] value);
    logic [DIAG_W-2:0] rounded;
    rounded = (DIAG_W - 1)'(({1'b0, value} + 24'd2) >> 2);
    if (rounded > (DIAG_W - 1)'({R_W{1'b1}})) return '1;
    return rounded[R_W-1:0];
  endfunction

  // Pairs (0,1) (0,2) (0,3) (1,2) (1,3) (2,3), then column by column from
  // column 4, top row first
  function automatic int unsigned pair_index(input int unsigned k, input int unsigned j);
    if (j >= LANES) return j * (j - 1) / 2 + k;
    case (k)
      0:       return j - 1;
      1:       return j + 1;
      default: return 5;
    endcase
  endfunction

  // ==========================================================================
  // Matrix buffers and column collection
  // ==========================================================================

  logic [BUF_ENTRIES-1:0]                            buf_used;
  logic [BUF_ENTRIES-1:0]                            buf_sorted;
  logic [BUF_ENTRIES-1:0]                            buf_wide;
  logic [    STREAMS-1:0][ PERM_W-1:0]               buf_perm         [BUF_ENTRIES];
  logic [   STREAM_W-1:0]                            buf_n_streams    [BUF_ENTRIES];
  logic [            3:0]                            buf_n_antennas   [BUF_ENTRIES];
  logic                                              buf_mmse         [BUF_ENTRIES];
  logic [    STREAMS-1:0][SIGMA_W-1:0]               buf_sigma        [BUF_ENTRIES];

  logic                                              collecting;
  logic [  BUF_IDX_W-1:0]                            collect_buf;
  logic [      COL_W-1:0]                            collect_next_col;

  logic                                              free_any;
  logic [  BUF_IDX_W-1:0]                            free_idx;
  logic                                              accept;
  logic                                              accept_token;
  logic                                              accept_col;
  logic                                              req_wide;
  logic                                              req_last_col;
  logic [  BUF_IDX_W-1:0]                            write_buf;
  logic [   ANTENNAS-1:0][        1:0][SAMPLE_W-1:0] masked_col;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int b = NUM_BUF - 1; b >= 0; b--) begin
      if (!buf_used[b]) begin
        free_any = 1'b1;
        free_idx = BUF_IDX_W'(b);
      end
    end
  end

  // Unused antennas and streams read as zero
  always_comb begin
    for (int i = 0; i < ANTENNAS; i++) begin
      if ((32'(req_i.col_idx) < 32'(req_i.params.n_streams))
          && (i < 32'(req_i.params.n_antennas))) begin
        masked_col[i] = req_i.column[i];
      end else begin
        masked_col[i] = '0;
      end
    end
  end

  // Matrix width from the beat's own stream count
  assign req_wide = req_i.params.n_streams > STREAM_W'(NARROW_STREAMS);
  assign req_last_col = req_wide ? (req_i.col_idx == COL_W'(STREAMS - 1))
                                 : (req_i.col_idx == COL_W'(LANES - 1));

  // Order queue
  logic order_in_valid;
  logic order_in_ready;
  order_t order_in;
  logic order_out_valid;
  logic order_out_ready;
  order_t order_head;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  // Ready is held low without a beat, so that an idle payload never reaches it
  always_comb begin
    if (!req_valid_i) req_ready_o = 1'b0;
    else if (req_i.end_only) req_ready_o = order_in_ready;
    else if (req_i.col_idx == '0) req_ready_o = free_any;
    else if (req_last_col) req_ready_o = order_in_ready;
    else req_ready_o = 1'b1;
  end

  assign accept               = req_valid_i && req_ready_o;
  assign accept_token         = accept && req_i.end_only;
  assign accept_col           = accept && !req_i.end_only;
  assign write_buf            = (req_i.col_idx == '0) ? free_idx : collect_buf;

  assign order_in_valid       = accept_token || (accept_col && req_last_col);
  assign order_in.token       = req_i.end_only;
  assign order_in.buf_idx     = write_buf;
  assign order_in.subcarrier  = req_i.subcarrier;
  assign order_in.bank        = req_i.bank;
  assign order_in.upload_last = req_i.upload_last;

  sit_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_in_valid),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_out_valid),
      .out_ready(order_out_ready),
      .out_data (order_head),
      .count    (order_count)
  );

  // ==========================================================================
  // Column norms and sort
  // ==========================================================================

  logic                             sort_done;
  logic [BUF_IDX_W-1:0]             sort_buf;
  logic [  STREAMS-1:0][PERM_W-1:0] sort_perm;

  sit_qrd_sort #(
      .NUM_BUF(NUM_BUF)
  ) u_sort (
      .clk         (clk),
      .rst_n       (rst_n),
      .col_valid_i (accept_col),
      .col_buf_i   (write_buf),
      .col_idx_i   (req_i.col_idx),
      .col_last_i  (req_last_col),
      .col_i       (masked_col),
      .n_streams_i (req_i.params.n_streams),
      .mmse_i      (req_i.params.mmse_en),
      .sigma2_i    (req_i.params.sigma2[req_i.col_idx]),
      .done_valid_o(sort_done),
      .done_buf_o  (sort_buf),
      .perm_o      (sort_perm)
  );

  // ==========================================================================
  // Slots and row feeder
  // ==========================================================================

  // Four-column matrices run on a frame of five slots of three cycles,
  // eight-column matrices on a frame of four slots of four cycles. Both
  // frames run from reset. Slots hold matrices of one width at a time.
  logic     [             1:0]                           frame_phase;
  logic     [  SLOT_IDX_W-1:0]                           frame_slot;
  logic     [  WIDE_IDX_W+1:0]                           wide_frame;
  logic     [  SLOT_IDX_W-1:0]                           wide_slot;
  logic                                                  narrow_issue;
  logic                                                  wide_issue;

  logic     [SLOT_ENTRIES-1:0]                           slot_busy;
  logic                                                  slots_wide;
  logic     [   BUF_IDX_W-1:0]                           slot_buf      [SLOT_ENTRIES];
  logic     [   ROW_IDX_W-1:0]                           slot_row      [SLOT_ENTRIES];
  logic     [   RES_IDX_W-1:0]                           slot_res      [SLOT_ENTRIES];
  logic     [     STREAMS-1:0][DIAG_W-1:0]               slot_init     [SLOT_ENTRIES];

  logic     [   RES_IDX_W-1:0]                           res_write_ptr;
  logic     [   RES_IDX_W-1:0]                           res_read_ptr;
  logic     [     RES_IDX_W:0]                           res_count;
  logic                                                  res_free;
  logic                                                  res_pop;

  logic                                                  head_wide;
  logic     [  SLOT_IDX_W-1:0]                           start_slot;
  logic     [  SLOT_IDX_W-1:0]                           run_slot;
  logic                                                  start_issue;
  logic                                                  run_issue;
  logic                                                  width_free;
  logic                                                  feed_free;
  logic                                                  token_go;
  logic                                                  start_go;
  logic                                                  row_go;
  logic     [  SLOT_IDX_W-1:0]                           go_slot;
  logic     [   BUF_IDX_W-1:0]                           feed_buf;
  logic     [   ROW_IDX_W-1:0]                           feed_row;
  logic     [   RES_IDX_W-1:0]                           feed_res;

  logic                                                  feed_valid;
  logic     [             1:0]                           feed_phase;
  logic     [             1:0]                           feed_last;
  row_tag_t                                              feed_tag;
  group_t                                                feed_x;
  group_t                                                feed_high;

  // Samples, one store per column so that a beat writes one store
  logic     [     STREAMS-1:0][       1:0][SAMPLE_W-1:0] feed_sample;

  for (genvar j = 0; j < STREAMS; j++) begin : g_column
    logic [ANTENNAS-1:0][1:0][SAMPLE_W-1:0] samples[BUF_ENTRIES];

    always_ff @(posedge clk) begin
      if (accept_col && (req_i.col_idx == COL_W'(j))) samples[write_buf] <= masked_col;
    end

    assign feed_sample[j] = samples[feed_buf][feed_row];
  end

  assign narrow_issue = (frame_phase == 2'd0);
  assign wide_issue = (wide_frame[1:0] == 2'd0);
  assign wide_slot = SLOT_IDX_W'(wide_frame[WIDE_IDX_W+1:2]);
  assign head_wide = buf_wide[order_head.buf_idx];
  assign start_slot = head_wide ? wide_slot : frame_slot;
  assign start_issue = head_wide ? wide_issue : narrow_issue;
  assign run_slot = slots_wide ? wide_slot : frame_slot;
  assign run_issue = slots_wide ? wide_issue : narrow_issue;

  // A matrix of the other width waits until every slot is free and the
  // feeder has sent the last beat of the row before
  assign width_free = (slot_busy == '0) || (slots_wide == head_wide);
  assign feed_last = feed_tag.wide ? WIDE_LAST_PHASE : NARROW_LAST_PHASE;
  assign feed_free = !feed_valid || (feed_phase == feed_last);

  assign res_free = (res_count != (RES_IDX_W + 1)'(NUM_RES));
  assign token_go = order_out_valid && order_head.token && res_free;
  assign start_go = start_issue && !slot_busy[start_slot] && width_free && feed_free
                    && order_out_valid && !order_head.token && buf_sorted[order_head.buf_idx]
                    && res_free;
  assign row_go = run_issue && slot_busy[run_slot];
  assign order_out_ready = token_go || start_go;

  assign go_slot = row_go ? run_slot : start_slot;
  assign feed_buf = row_go ? slot_buf[run_slot] : order_head.buf_idx;
  assign feed_row = row_go ? slot_row[run_slot] : '0;
  assign feed_res = row_go ? slot_res[run_slot] : res_write_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase      <= '0;
      frame_slot       <= '0;
      wide_frame       <= '0;
      slot_busy        <= '0;
      slots_wide       <= 1'b0;
      buf_used         <= '0;
      buf_sorted       <= '0;
      collecting       <= 1'b0;
      collect_buf      <= '0;
      collect_next_col <= '0;
      feed_valid       <= 1'b0;
      feed_phase       <= '0;
      feed_tag         <= '0;
      for (int s = 0; s < SLOT_ENTRIES; s++) slot_row[s] <= '0;
    end else begin
      // Frames
      if (frame_phase == 2'd2) begin
        frame_phase <= '0;
        frame_slot  <= (frame_slot == SLOT_IDX_W'(NUM_SLOTS - 1)) ? '0 : frame_slot + 1'b1;
      end else begin
        frame_phase <= frame_phase + 1'b1;
      end
      wide_frame <= wide_frame + 1'b1;

      // Collection
      if (accept_col) begin
        collect_next_col <= req_i.col_idx + 1'b1;
        if (req_i.col_idx == '0) begin
          buf_used[free_idx]   <= 1'b1;
          buf_sorted[free_idx] <= 1'b0;
          collect_buf          <= free_idx;
          collecting           <= 1'b1;
        end
        if (req_last_col) collecting <= 1'b0;
      end
      if (sort_done) buf_sorted[sort_buf] <= 1'b1;

      // Slot bookkeeping
      if (start_go) begin
        slot_busy[start_slot] <= 1'b1;
        slot_row[start_slot]  <= ROW_IDX_W'(1);
        slots_wide            <= head_wide;
      end
      if (row_go) begin
        slot_row[run_slot] <= slot_row[run_slot] + 1'b1;
        if (slot_row[run_slot] == ROW_IDX_W'(LAST_ROW)) begin
          slot_busy[run_slot]          <= 1'b0;
          buf_used[slot_buf[run_slot]] <= 1'b0;
        end
      end

      // Feeder phases: the H row in one or two groups, then two groups of
      // the identity row
      if (row_go || start_go) begin
        feed_valid          <= 1'b1;
        feed_phase          <= '0;
        feed_tag.wide       <= row_go ? slots_wide : head_wide;
        feed_tag.ctx        <= go_slot;
        feed_tag.res        <= feed_res;
        feed_tag.row        <= feed_row;
        feed_tag.n_streams  <= buf_n_streams[feed_buf];
        feed_tag.n_antennas <= buf_n_antennas[feed_buf];
      end else if (feed_valid && (feed_phase != feed_last)) begin
        feed_phase <= feed_phase + 1'b1;
      end else begin
        feed_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    // Buffer contents
    if (accept_col) begin
      if (req_i.col_idx == '0) begin
        buf_wide[write_buf]       <= req_wide;
        buf_n_streams[write_buf]  <= req_i.params.n_streams;
        buf_n_antennas[write_buf] <= req_i.params.n_antennas;
        buf_mmse[write_buf]       <= req_i.params.mmse_en;
        buf_sigma[write_buf]      <= req_i.params.sigma;
      end
    end
    if (sort_done) buf_perm[sort_buf] <= sort_perm;

    // Slot contents
    if (start_go) begin
      slot_buf[start_slot] <= order_head.buf_idx;
      slot_res[start_slot] <= res_write_ptr;
      for (int k = 0; k < STREAMS; k++) begin
        if (buf_mmse[order_head.buf_idx]) begin
          slot_init[start_slot][k] <= DIAG_W'(
              buf_sigma[order_head.buf_idx][buf_perm[order_head.buf_idx][k]]);
        end else begin
          slot_init[start_slot][k] <= '0;
        end
      end
    end

    // Row beats
    if (row_go || start_go) begin
      for (int k = 0; k < LANES; k++) begin
        for (int part = 0; part < 2; part++) begin
          feed_x[k][part] <= {
            {(LANE_W - SAMPLE_W - 4) {feed_sample[buf_perm[feed_buf][k]][part][SAMPLE_W-1]}},
            feed_sample[buf_perm[feed_buf][k]][part],
            4'd0
          };
          feed_high[k][part] <= {
            {(LANE_W - SAMPLE_W - 4) {feed_sample[buf_perm[feed_buf][LANES+k]][part][SAMPLE_W-1]}},
            feed_sample[buf_perm[feed_buf][LANES+k]][part],
            4'd0
          };
        end
      end
    end else if (feed_valid && (feed_phase != feed_last)) begin
      if (feed_tag.wide && (feed_phase == 2'd0)) begin
        feed_x <= feed_high;
      end else begin
        for (int l = 0; l < LANES; l++) begin
          feed_x[l][0] <= (32'(feed_tag.row) == 4 * (32'(feed_phase) - 32'(feed_tag.wide))
                           + 32'(l)) ? LANE_ONE : '0;
          feed_x[l][1] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Row processors
  // ==========================================================================

  logic     [  STREAMS:0]              row_valid;
  logic     [  STREAMS:0][        1:0] row_phase;
  row_tag_t [  STREAMS:0]              row_tag;
  group_t   [  STREAMS:0]              row_x;
  logic     [STREAMS-1:0]              chain_valid;
  group_t   [STREAMS-1:0]              row_state;
  logic     [STREAMS-1:0]              diag_valid;
  row_tag_t [STREAMS-1:0]              diag_tag;
  logic     [STREAMS-1:0][ DIAG_W-1:0] diag_r;
  logic     [STREAMS-1:0][INV_R_W-1:0] diag_inv;

  assign row_valid[0] = feed_valid;
  assign row_phase[0] = feed_phase;
  assign row_tag[0]   = feed_tag;
  assign row_x[0]     = feed_x;

  // The last processor hands on an all-zero row that nothing reads
  // verilator lint_off UNUSEDSIGNAL
  group_t last_x;
  // verilator lint_on UNUSEDSIGNAL
  assign last_x = row_x[STREAMS];

  for (genvar k = 0; k < STREAMS; k++) begin : g_row
    // Rows of four-column matrices stop after processor 3
    if (k < LANES) begin : g_all
      assign chain_valid[k] = row_valid[k];
    end else begin : g_wide
      assign chain_valid[k] = row_valid[k] && row_tag[k].wide;
    end

    sit_qrd_row #(
        .ROW      (k),
        .NUM_SLOTS(NUM_SLOTS),
        .tag_t    (row_tag_t)
    ) u_row (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid_i  (chain_valid[k]),
        .in_phase_i  (row_phase[k]),
        .in_tag_i    (row_tag[k]),
        .in_x_i      (row_x[k]),
        .init_r_i    (slot_init[row_tag[k].ctx][k]),
        .out_valid_o (row_valid[k+1]),
        .out_phase_o (row_phase[k+1]),
        .out_tag_o   (row_tag[k+1]),
        .out_x_o     (row_x[k+1]),
        .out_state_o (row_state[k]),
        .diag_valid_o(diag_valid[k]),
        .diag_tag_o  (diag_tag[k]),
        .diag_r_o    (diag_r[k]),
        .diag_inv_o  (diag_inv[k])
    );
  end

  // ==========================================================================
  // Result entries
  // ==========================================================================

  logic [  NUM_RES-1:0]             res_done;
  logic [  NUM_RES-1:0]             res_token;
  logic [  NUM_RES-1:0]             res_wide;
  logic [     SC_W-1:0]             res_subcarrier  [NUM_RES];
  logic                             res_bank        [NUM_RES];
  logic                             res_last        [NUM_RES];
  logic [  STREAMS-1:0][PERM_W-1:0] res_perm        [NUM_RES];
  logic                             res_alloc;
  logic                             narrow_complete;
  logic                             wide_complete;

  // Queue state of the next cycle
  logic [RES_IDX_W-1:0]             res_read_next;
  logic [  NUM_RES-1:0]             done_next;
  logic [  RES_IDX_W:0]             count_next;
  logic [RES_IDX_W-1:0]             head_next;
  logic                             head_alloc;
  logic                             next_token;
  logic                             next_wide;
  logic                             rsp_valid_q;

  assign res_alloc = token_go || start_go;
  assign res_pop = rsp_valid_q && rsp_ready_i;
  assign narrow_complete = row_valid[LANES] && !row_tag[LANES].wide
                           && (row_phase[LANES] == NARROW_LAST_PHASE)
                           && (row_tag[LANES].row == ROW_IDX_W'(LAST_ROW));
  assign wide_complete = row_valid[STREAMS] && (row_phase[STREAMS] == WIDE_LAST_PHASE)
                         && (row_tag[STREAMS].row == ROW_IDX_W'(LAST_ROW));

  always_comb begin
    done_next = res_done;
    if (res_alloc) done_next[res_write_ptr] = token_go;
    if (narrow_complete) done_next[row_tag[LANES].res] = 1'b1;
    if (wide_complete) done_next[row_tag[STREAMS].res] = 1'b1;
  end

  assign count_next = res_count + (RES_IDX_W + 1)'(res_alloc) - (RES_IDX_W + 1)'(res_pop);
  assign head_next  = res_pop ? res_read_next : res_read_ptr;
  assign head_alloc = res_alloc && (res_write_ptr == head_next);
  assign next_token = res_token[res_read_next];
  assign next_wide  = res_wide[res_read_next];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_write_ptr <= '0;
      res_read_ptr  <= '0;
      res_read_next <= RES_IDX_W'(1);
      res_count     <= '0;
      res_done      <= '0;
      rsp_valid_q   <= 1'b0;
    end else begin
      if (res_alloc) res_write_ptr <= res_write_ptr + 1'b1;
      if (res_pop) begin
        res_read_ptr  <= res_read_next;
        res_read_next <= res_read_next + 1'b1;
      end
      res_count   <= count_next;
      res_done    <= done_next;
      rsp_valid_q <= (count_next != '0) && done_next[head_next];
    end
  end

  // Allocation in queue order
  always_ff @(posedge clk) begin
    if (res_alloc) begin
      res_token[res_write_ptr]      <= token_go;
      res_wide[res_write_ptr]       <= head_wide && !token_go;
      res_subcarrier[res_write_ptr] <= order_head.subcarrier;
      res_bank[res_write_ptr]       <= order_head.bank;
      res_last[res_write_ptr]       <= order_head.upload_last;
      res_perm[res_write_ptr]       <= buf_perm[order_head.buf_idx];
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  // Every output register holds the head entry of the queue at all times. It
  // loads the next entry when the head transfers, takes the writes to the
  // head as they are made, and clears when a new entry becomes the head at
  // once. Fields that the result does not carry load as zero.
  logic [   SC_W-1:0]                              out_subcarrier;
  logic                                            out_bank;
  logic                                            out_last;
  logic                                            out_token;
  logic [STREAMS-1:0][  PERM_W-1:0]                out_perm;
  logic [STREAMS-1:0][ANTENNAS-1:0][1:0][QH_W-1:0] out_qh;
  logic [STREAMS-1:0][     R_W-1:0]                out_diag;
  logic [STREAMS-1:0][ INV_R_W-1:0]                out_inv;
  logic [STREAMS-1:0][ STREAMS-1:0][1:0][ R_W-1:0] out_off;

  always_ff @(posedge clk) begin
    if (head_alloc) begin
      out_subcarrier <= order_head.subcarrier;
      out_bank       <= order_head.bank;
      out_last       <= order_head.upload_last;
      out_token      <= token_go;
      out_perm       <= token_go ? '0 : buf_perm[order_head.buf_idx];
    end else if (res_pop) begin
      out_subcarrier <= res_subcarrier[res_read_next];
      out_bank       <= res_bank[res_read_next];
      out_last       <= res_last[res_read_next];
      out_token      <= next_token;
      out_perm       <= next_token ? '0 : res_perm[res_read_next];
    end
  end

  // Rows of R and Q^H, one store of each per row processor, each with its
  // own copies of the head and next entry numbers. Columns 0 to 3 of R come
  // with the first beat of the last row, columns 4 to 7 of an eight-column
  // matrix with the second, and Q^H with the two identity beats.
  for (genvar k = 0; k < STREAMS; k++) begin : g_result_row
    localparam int unsigned FIRST = k + 1;
    localparam logic WIDE_ROW = (k >= LANES);

    (* keep *) logic [RES_IDX_W-1:0] head_entry;
    (* keep *) logic [RES_IDX_W-1:0] next_entry;

    logic [ANTENNAS-1:0][1:0][QH_W-1:0] qh_row[NUM_RES];
    logic [R_W+INV_R_W-1:0] diag_row[NUM_RES];
    logic last_row;
    logic qh_beat;
    logic qh_high;
    logic [RES_IDX_W-1:0] write_res;
    logic [ANTENNAS-1:0] qh_write;
    logic [ANTENNAS-1:0][1:0][QH_W-1:0] qh_data;
    logic diag_write;
    logic [RES_IDX_W-1:0] diag_res;
    logic [R_W+INV_R_W-1:0] diag_data;
    logic [R_W+INV_R_W-1:0] diag_out;
    logic [ANTENNAS-1:0][1:0][QH_W-1:0] qh_out;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_entry <= '0;
        next_entry <= RES_IDX_W'(1);
      end else if (res_pop) begin
        head_entry <= next_entry;
        next_entry <= next_entry + 1'b1;
      end
    end

    assign last_row = row_valid[k+1] && (row_tag[k+1].row == ROW_IDX_W'(LAST_ROW));
    assign write_res = row_tag[k+1].res;
    assign qh_beat = last_row && (row_phase[k+1] > 2'(row_tag[k+1].wide));
    assign qh_high = (row_phase[k+1] == (row_tag[k+1].wide ? WIDE_LAST_PHASE : NARROW_LAST_PHASE));

    // Diagonal and reciprocal from the state after the last row
    assign diag_write = diag_valid[k] && (diag_tag[k].row == ROW_IDX_W'(LAST_ROW));
    assign diag_res = diag_tag[k].res;
    assign diag_data = (k < 32'(diag_tag[k].n_streams)) ? {round_diag(diag_r[k]), diag_inv[k]} : '0;

    always_comb begin
      for (int i = 0; i < ANTENNAS; i++) begin
        qh_write[i] = qh_beat && (qh_high == (i >= LANES));
        for (int part = 0; part < 2; part++) begin
          if (k < 32'(row_tag[k+1].n_streams)) begin
            qh_data[i][part] = round_qh(row_state[k][i%LANES][part]);
          end else begin
            qh_data[i][part] = '0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (diag_write) diag_row[diag_res] <= diag_data;
      for (int i = 0; i < ANTENNAS; i++) begin
        if (qh_write[i]) qh_row[write_res][i] <= qh_data[i];
      end
    end

    always_ff @(posedge clk) begin
      if (head_alloc || (res_pop && (next_token || (WIDE_ROW && !next_wide)))) begin
        diag_out <= '0;
      end else if (res_pop) begin
        diag_out <= (diag_write && (diag_res == next_entry)) ? diag_data : diag_row[next_entry];
      end else if (diag_write && (diag_res == head_entry)) begin
        diag_out <= diag_data;
      end
      for (int i = 0; i < ANTENNAS; i++) begin
        if (head_alloc || (res_pop && (next_token || (WIDE_ROW && !next_wide)))) begin
          qh_out[i] <= '0;
        end else if (res_pop) begin
          qh_out[i] <= (qh_write[i] && (write_res == next_entry)) ? qh_data[i]
                                                                  : qh_row[next_entry][i];
        end else if (qh_write[i] && (write_res == head_entry)) begin
          qh_out[i] <= qh_data[i];
        end
      end
    end

    assign out_qh[k]   = qh_out;
    assign out_diag[k] = diag_out[INV_R_W+:R_W];
    assign out_inv[k]  = diag_out[INV_R_W-1:0];

    if (k < STREAMS - 1) begin : g_off
      logic [STREAMS-1:FIRST][1:0][R_W-1:0] off_row[NUM_RES];
      logic [STREAMS-1:FIRST] off_write;
      logic [STREAMS-1:FIRST][1:0][R_W-1:0] off_data;
      logic [STREAMS-1:FIRST][1:0][R_W-1:0] off_out;

      always_comb begin
        for (int j = FIRST; j < STREAMS; j++) begin
          if (j < LANES) begin
            off_write[j] = last_row && (row_phase[k+1] == 2'd0);
          end else begin
            off_write[j] = last_row && row_tag[k+1].wide && (row_phase[k+1] == 2'd1);
          end
          for (int part = 0; part < 2; part++) begin
            if (j < 32'(row_tag[k+1].n_streams)) begin
              off_data[j][part] = round_r(row_state[k][j%LANES][part]);
            end else begin
              off_data[j][part] = '0;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        for (int j = FIRST; j < STREAMS; j++) begin
          if (off_write[j]) off_row[write_res][j] <= off_data[j];
        end
      end

      always_ff @(posedge clk) begin
        for (int j = FIRST; j < STREAMS; j++) begin
          if (head_alloc || (res_pop && (next_token || ((j >= LANES) && !next_wide)))) begin
            off_out[j] <= '0;
          end else if (res_pop) begin
            off_out[j] <= (off_write[j] && (write_res == next_entry)) ? off_data[j]
                                                                      : off_row[next_entry][j];
          end else if (off_write[j] && (write_res == head_entry)) begin
            off_out[j] <= off_data[j];
          end
        end
      end

      assign out_off[k] = {off_out, (FIRST * 2 * R_W)'(0)};
    end else begin : g_no_off
      assign out_off[k] = '0;
    end

`ifndef SYNTHESIS
    a_entry_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (head_entry == res_read_ptr) && (next_entry == res_read_next));
`endif
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign rsp_valid_o = rsp_valid_q;
  assign busy_o      = collecting || (order_count != '0) || (res_count != '0);

  always_comb begin
    rsp_o             = '0;
    rsp_o.subcarrier  = out_subcarrier;
    rsp_o.bank        = out_bank;
    rsp_o.upload_last = out_last;
    rsp_o.end_only    = out_token;
    rsp_o.rrec.perm   = out_perm;
    rsp_o.qh          = out_qh;
    rsp_o.rrec.r_diag = out_diag;
    rsp_o.rrec.inv_r  = out_inv;
    for (int j = 1; j < STREAMS; j++) begin
      for (int k = 0; k < j; k++) begin
        rsp_o.rrec.r_off[pair_index(k, j)] = out_off[k][j];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  a_column_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept_col |-> req_i.col_idx == (collecting ? collect_next_col : '0));
  a_width_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept_col && collecting |-> req_wide == buf_wide[collect_buf]);
  a_no_token_in_matrix :
  assert property (@(posedge clk) disable iff (!rst_n) accept_token |-> !collecting);
  a_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept_col && (req_i.col_idx == '0) |-> !buf_used[free_idx]);
  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) res_count <= (RES_IDX_W + 1)'(NUM_RES));
  a_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_go |-> !slot_busy[start_slot]);
  a_one_width :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_go && (slot_busy != '0) |-> slots_wide == head_wide);
  a_feed_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_go || start_go) |-> !feed_valid || (feed_phase == feed_last));
  a_narrow_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   narrow_complete |-> !res_done[row_tag[LANES].res]);
  a_wide_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wide_complete |-> !res_done[row_tag[STREAMS].res]);
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o |-> busy_o);
`endif

endmodule
