// ============================================================================
// sit_kbest_lane.sv : K-best lane, constants, stage chain and leaves
// ============================================================================

module sit_kbest_lane
  import sit_pkg::*;
#(
    parameter type load_t = sit_ctx_load_t,
    parameter type res_t  = sit_result_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic        [TIME_W-1:0] cycle_i,
    input  logic                     load_valid_i,
    input  load_t                    load_i,
    input  sit_labels_t [       1:0] labels_i,
    output logic                     free_o,
    output logic                     res_valid_o,
    input  logic                     res_ready_i,
    output res_t                     res_o
);

  // ==========================================================================
  // Schedule
  // ==========================================================================

  // A vector loaded in cycle t takes frame f = (t + FRAME_LEAD) / 16, and
  // its constants are written in the first cycle after the load with phase
  // 5. Turn j of stage q falls in cycle 16f + 80q + slot + 4j with slot
  // f mod 4, and the last stage hands its leaves to the leaf unit from cycle
  // 16f + 1203 + slot. The lead puts the end of every vector 8 to 26 cycles
  // ahead of its release.
  localparam int unsigned PHASE_W = 12;
  localparam int unsigned FRAME_LEAD = 67;
  localparam logic [3:0] WRITE_PHASE = 4'd5;
  localparam int unsigned LAST_TURNS = KB_PERIOD * (KB_STAGES - 1);
  localparam logic [PHASE_W-1:0] VEC_READ_OFFSET = PHASE_W'(LAST_TURNS + 1);
  localparam logic [PHASE_W-1:0] START_OFFSET = PHASE_W'(LAST_TURNS + 2);
  // The end follows the slot's last possible leaf by three cycles, in the
  // cycle of the start of the slot's next vector, because a slot's vectors
  // follow each other at 64 cycles and its leaves span 61
  localparam logic [PHASE_W-1:0] END_OFFSET = PHASE_W'(LAST_TURNS + 4 * KB_TURNS + 2);
  localparam int unsigned BUSY_CYCLES = KB_FRAME - 2;
  // The root waits until the vector eight frames earlier has left stage 0
  localparam int unsigned ROOT_DELAY = 7;
  // The live bit cleared at each frame lies far from both the newest load
  // and the oldest vector still at the leaves
  localparam int unsigned CLEAR_AHEAD = 40;
  localparam int unsigned DEPTH = 128;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef struct packed {
    logic       hit;
    logic [7:0] frame;
  } event_t;

  function automatic event_t frame_event(input logic [PHASE_W-1:0] cycle,
                                         input logic [PHASE_W-1:0] offset);
    logic [PHASE_W-1:0] phase;
    event_t found;
    phase       = cycle - offset;
    found.hit   = (phase[3:2] == 2'b00) && (phase[1:0] == phase[5:4]);
    found.frame = phase[PHASE_W-1:4];
    return found;
  endfunction

  // Pair index of a lower and an upper stream, as in the R record
  function automatic int pair_of(input int lower, input int upper);
    if (upper < NARROW_STREAMS) return (lower == 0) ? upper - 1 : lower + upper;
    return upper * (upper - 1) / 2 + lower;
  endfunction

  // ==========================================================================
  // Local time
  // ==========================================================================

  // The schedule runs from a registered copy of the cycle counter, so that
  // no event decode follows the input delay of the counter
  logic [PHASE_W-1:0] now_q;

  always_ff @(posedge clk) begin
    now_q <= cycle_i[PHASE_W-1:0] + 1'b1;
  end

  // ==========================================================================
  // Load
  // ==========================================================================

  logic  [$clog2(BUSY_CYCLES+1)-1:0] busy_q;
  // The cap and its enable play no part in K-best
  /* verilator lint_off UNUSEDSIGNAL */
  load_t                             load_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [               TIME_W-1:0] load_time_q;
  logic  [               ADDR_W-1:0] load_frame_q;
  logic                              pending_q;
  logic                              pending_next;
  logic                              root_valid;
  logic  [           ROOT_DELAY-1:0] root_delay;
  logic                              write_now;
  logic                              write_next;
  logic  [               ADDR_W-1:0] load_frame_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [               ADDR_W+3:0] lead_time;
  /* verilator lint_on UNUSEDSIGNAL */

  // The constants are written in the first cycle with phase WRITE_PHASE
  // after the load. The write is decided a cycle ahead, so that the RAM
  // address and enables come from registers.
  assign free_o          = (busy_q == '0) && !load_valid_i;
  assign root_valid      = root_delay[ROOT_DELAY-1];
  assign lead_time       = cycle_i[ADDR_W+3:0] + (ADDR_W + 4)'(FRAME_LEAD);
  assign pending_next    = load_valid_i || (pending_q && !write_now);
  assign write_next      = pending_next && (now_q[3:0] == WRITE_PHASE - 1'b1);
  assign load_frame_next = load_valid_i ? lead_time[ADDR_W+3:4] : load_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      pending_q  <= 1'b0;
      write_now  <= 1'b0;
      root_delay <= '0;
    end else begin
      if (load_valid_i) busy_q <= ($bits(busy_q))'(BUSY_CYCLES);
      else if (busy_q != '0) busy_q <= busy_q - 1'b1;
      pending_q  <= pending_next;
      write_now  <= write_next;
      root_delay <= {root_delay[ROOT_DELAY-2:0], load_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    load_frame_q <= load_frame_next;
    if (load_valid_i) begin
      load_q      <= load_i;
      load_time_q <= cycle_i;
    end
  end

  // Levels of the tree, every value above them zero
  logic [LEVELS-1:0]            level_used;
  logic [LEVELS-1:0][      2:0] level_bits;
  logic [LEVELS-1:0][  Z_W-1:0] level_resid;
  logic [LEVELS-1:0][CTR_W-1:0] level_center;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      level_used[level]   = LEVEL_W'(level) < load_q.n_levels;
      level_bits[level]   = level_used[level] ? load_q.pam_bits[level] : '0;
      level_resid[level]  = level_used[level] ? load_q.resid[level] : '0;
      level_center[level] = level_used[level] ? load_q.center[level] : '0;
    end
  end

  // ==========================================================================
  // Vectors in flight, one bit per frame
  // ==========================================================================

  logic [  DEPTH-1:0] live_q;
  logic [ ADDR_W-1:0] write_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDR_W+3:0] clear_time;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              clear_q;
  logic [ ADDR_W-1:0] clear_frame_q;

  // The frame cleared in the next cycle lies CLEAR_AHEAD frames on
  assign write_addr = load_frame_q;
  assign clear_time = now_q[ADDR_W+3:0] + (ADDR_W + 4)'(KB_FRAME * CLEAR_AHEAD + 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_q <= 1'b0;
    else clear_q <= now_q[3:0] == WRITE_PHASE - 1'b1;
  end

  always_ff @(posedge clk) begin
    clear_frame_q <= clear_time[ADDR_W+3:4];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (clear_q) live_q[clear_frame_q] <= 1'b0;
      if (write_now) live_q[write_addr] <= 1'b1;
    end
  end

  // ==========================================================================
  // Stream constants, one single-port RAM per stream
  // ==========================================================================

  // Row of stream k: both levels' residuals and centers, the scale, the
  // level sizes and K, then the coefficients of the pairs with the streams
  // above k, nearest first
  typedef struct packed {
    logic [KB_K_W-1:0]      k;
    logic [LEVELS-1:0][2:0] bits;
    logic [G_W-1:0]         g;
    logic [1:0][CTR_W-1:0]  center;
    logic [1:0][Z_W-1:0]    resid;
  } row_head_t;

  typedef struct packed {
    logic [1:0][AN_W-1:0] a_norm;
    logic [1:0][A_W-1:0]  a;
  } row_coef_t;

  localparam int unsigned HEAD_W = $bits(row_head_t);
  localparam int unsigned COEF_W = $bits(row_coef_t);
  localparam int unsigned ROW_MAX_W = HEAD_W + (STREAMS - 1) * COEF_W;

  logic      [  STREAMS-1:0][ROW_MAX_W-1:0] row_rdata;
  row_head_t [  STREAMS-1:0]                row_head;
  row_coef_t [  STREAMS-1:0][  STREAMS-2:0] row_coef;

  // Per stage, the read of its row in the next cycle; stage 0 takes the
  // root from the load
  logic      [KB_STAGES-1:0]                stage_read;
  logic      [KB_STAGES-1:0][   ADDR_W-1:0] stage_read_frame;

  assign stage_read[0]       = 1'b0;
  assign stage_read_frame[0] = '0;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    localparam int unsigned UPPER = STREAMS - 1 - stream;
    localparam int unsigned ROW_W = HEAD_W + UPPER * COEF_W;
    localparam int unsigned ODD_STAGE = KB_STAGES - 1 - 2 * stream;
    localparam int unsigned EVEN_STAGE = KB_STAGES - 2 - 2 * stream;

    row_head_t              head;
    logic      [ ROW_W-1:0] packed_row;
    logic                   read_odd;
    logic                   read_even;
    logic                   ram_en;
    logic                   ram_we;
    logic      [ADDR_W-1:0] ram_addr;
    logic      [ ROW_W-1:0] ram_rdata;

    always_comb begin
      head           = '0;
      head.k         = load_q.kb_k;
      head.bits      = level_bits;
      head.g         = load_q.g[stream];
      head.center[1] = level_center[2*stream+1];
      head.center[0] = level_center[2*stream];
      head.resid[1]  = level_resid[2*stream+1];
      head.resid[0]  = level_resid[2*stream];
      packed_row     = ROW_W'(head);
      for (int upper = 0; upper < int'(UPPER); upper++) begin
        row_coef_t coef;
        int        pair;
        pair                                    = pair_of(stream, stream + 1 + upper);
        coef.a                                  = load_q.a[pair];
        coef.a_norm                             = load_q.a_norm[pair];
        packed_row[HEAD_W+upper*COEF_W+:COEF_W] = coef;
      end
    end

    assign read_odd = stage_read[ODD_STAGE];
    if (EVEN_STAGE > 0) begin : g_even
      assign read_even = stage_read[EVEN_STAGE];
    end else begin : g_root
      assign read_even = 1'b0;
    end

    // Access of the next cycle, so that the RAM sees only registers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_en <= 1'b0;
        ram_we <= 1'b0;
      end else begin
        ram_en <= write_next || read_odd || read_even;
        ram_we <= write_next;
      end
    end

    always_ff @(posedge clk) begin
      ram_addr <= write_next ? load_frame_next :
          (read_odd ? stage_read_frame[ODD_STAGE] : stage_read_frame[EVEN_STAGE]);
    end

    sit_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(ROW_W)
    ) u_row (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(packed_row),
        .rdata(ram_rdata)
    );

    assign row_rdata[stream] = ROW_MAX_W'(ram_rdata);
    assign row_head[stream]  = row_head_t'(row_rdata[stream][HEAD_W-1:0]);
    for (genvar upper = 0; upper < STREAMS - 1; upper++) begin : g_coef
      assign row_coef[stream][upper] = row_coef_t'(row_rdata[stream][HEAD_W+upper*COEF_W+:COEF_W]);
    end

`ifndef SYNTHESIS
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {write_next, read_odd, read_even}
    ));
`endif
  end

  // ==========================================================================
  // Stage chain
  // ==========================================================================

  logic       [KB_STAGES-1:0]             param_valid;
  logic       [KB_STAGES-1:0][       2:0] param_set;
  logic       [KB_STAGES-1:0][KB_K_W-1:0] param_k;
  logic       [KB_STAGES-1:0][       2:0] param_bits;
  logic       [KB_STAGES-1:0][   G_W-1:0] param_g;
  logic       [KB_STAGES-1:0]             entry_valid;
  logic       [KB_STAGES-1:0][       2:0] entry_set;
  logic       [KB_STAGES-1:0][       3:0] entry_rank;
  logic       [KB_STAGES-1:0][ PED_W-1:0] entry_ped;
  sit_order_t [KB_STAGES-1:0]             entry_order;
  logic       [KB_STAGES-1:0]             record_valid;
  logic       [KB_STAGES-1:0][       2:0] record_set;
  logic       [KB_STAGES-1:0][       3:0] record_rank;
  sit_path_t  [KB_STAGES-1:0]             record_path;
  logic       [KB_STAGES-1:0][ PED_W-1:0] record_ped;
  logic       [KB_STAGES-1:0][   Z_W-1:0] record_z;
  logic       [KB_STAGES-1:0]             surv_valid;
  logic       [KB_STAGES-1:0][       2:0] surv_set;
  // The ranks of the last level are not needed by the leaf unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [KB_STAGES-1:0][       3:0] surv_rank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [KB_STAGES-1:0][ PED_W-1:0] surv_ped;
  sit_path_t  [KB_STAGES-1:0]             surv_path;

  // Root: the single survivor above the top level, with its first child
  logic       [          2:0]             root_set;
  logic       [          2:0]             root_tag;

  assign root_set = load_frame_q[2:0];

  sit_kbest_child #(
      .TAG_W(3)
  ) u_root (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(root_valid),
      .z_i    (level_resid[LEVELS-1]),
      .c_i    (level_center[LEVELS-1]),
      .g_i    (load_q.g[STREAMS-1]),
      .bits_i (level_bits[LEVELS-1]),
      .ped_i  ('0),
      .tag_i  (root_set),
      .valid_o(entry_valid[0]),
      .ped_o  (entry_ped[0]),
      .order_o(entry_order[0]),
      .tag_o  (root_tag)
  );

  assign entry_set[0]    = root_tag;
  assign entry_rank[0]   = '0;
  assign param_valid[0]  = root_valid;
  assign param_set[0]    = root_set;
  assign param_k[0]      = load_q.kb_k;
  assign param_bits[0]   = level_bits[LEVELS-1];
  assign param_g[0]      = load_q.g[STREAMS-1];
  assign record_valid[0] = root_valid;
  assign record_set[0]   = root_set;
  assign record_rank[0]  = '0;
  assign record_path[0]  = '0;
  assign record_ped[0]   = '0;
  assign record_z[0]     = level_resid[LEVELS-1];

  function automatic logic [STREAMS-2:0][1:0][A_W-1:0] row_coef_a(
      input row_coef_t [STREAMS-2:0] coef);
    logic [STREAMS-2:0][1:0][A_W-1:0] value;
    for (int upper = 0; upper < STREAMS - 1; upper++) value[upper] = coef[upper].a;
    return value;
  endfunction

  function automatic logic [STREAMS-2:0][1:0][AN_W-1:0] row_coef_a_norm(
      input row_coef_t [STREAMS-2:0] coef);
    logic [STREAMS-2:0][1:0][AN_W-1:0] value;
    for (int upper = 0; upper < STREAMS - 1; upper++) value[upper] = coef[upper].a_norm;
    return value;
  endfunction

  for (genvar stage = 0; stage < KB_STAGES; stage++) begin : g_stage
    if (stage > 0) begin : g_fill
      localparam int unsigned STREAM = (KB_STAGES - 1 - stage) / 2;

      sit_kbest_fill #(
          .STAGE(stage)
      ) u_fill (
          .clk           (clk),
          .rst_n         (rst_n),
          .cycle_i       (TIME_W'(now_q)),
          .read_next_o      (stage_read[stage]),
          .read_next_frame_o(stage_read_frame[stage]),
          .row_resid_i   (row_head[STREAM].resid),
          .row_center_i  (row_head[STREAM].center),
          .row_g_i       (row_head[STREAM].g),
          .row_bits_i    (row_head[STREAM].bits),
          .row_k_i       (row_head[STREAM].k),
          .row_a_i       (row_coef_a(row_coef[STREAM])),
          .row_a_norm_i  (row_coef_a_norm(row_coef[STREAM])),
          .surv_valid_i  (surv_valid[stage-1]),
          .surv_set_i    (surv_set[stage-1]),
          .surv_rank_i   (surv_rank[stage-1]),
          .surv_ped_i    (surv_ped[stage-1]),
          .surv_path_i   (surv_path[stage-1]),
          .param_valid_o (param_valid[stage]),
          .param_set_o   (param_set[stage]),
          .param_k_o     (param_k[stage]),
          .param_bits_o  (param_bits[stage]),
          .param_g_o     (param_g[stage]),
          .entry_valid_o (entry_valid[stage]),
          .entry_set_o   (entry_set[stage]),
          .entry_rank_o  (entry_rank[stage]),
          .entry_ped_o   (entry_ped[stage]),
          .entry_order_o (entry_order[stage]),
          .record_valid_o(record_valid[stage]),
          .record_set_o  (record_set[stage]),
          .record_rank_o (record_rank[stage]),
          .record_path_o (record_path[stage]),
          .record_ped_o  (record_ped[stage]),
          .record_z_o    (record_z[stage])
      );
    end

    sit_kbest_stage #(
        .STAGE(stage)
    ) u_stage (
        .clk           (clk),
        .rst_n         (rst_n),
        .cycle_i       (TIME_W'(now_q)),
        .param_valid_i (param_valid[stage]),
        .param_set_i   (param_set[stage]),
        .param_k_i     (param_k[stage]),
        .param_bits_i  (param_bits[stage]),
        .param_g_i     (param_g[stage]),
        .entry_valid_i (entry_valid[stage]),
        .entry_set_i   (entry_set[stage]),
        .entry_rank_i  (entry_rank[stage]),
        .entry_ped_i   (entry_ped[stage]),
        .entry_order_i (entry_order[stage]),
        .record_valid_i(record_valid[stage]),
        .record_set_i  (record_set[stage]),
        .record_rank_i (record_rank[stage]),
        .record_path_i (record_path[stage]),
        .record_ped_i  (record_ped[stage]),
        .record_z_i    (record_z[stage]),
        .surv_valid_o  (surv_valid[stage]),
        .surv_set_o    (surv_set[stage]),
        .surv_rank_o   (surv_rank[stage]),
        .surv_ped_o    (surv_ped[stage]),
        .surv_path_o   (surv_path[stage])
    );
  end

  // ==========================================================================
  // Leaves and result
  // ==========================================================================

  localparam int unsigned VEC_W = $bits(sit_kb_vec_t);

  sit_kb_vec_t              vec_wdata;
  logic         [VEC_W-1:0] vec_rdata;
  event_t                   vec_read_next;
  event_t                   start_next;
  event_t                   end_next;
  logic                     vec_en;
  logic                     vec_we;
  logic         [ADDR_W-1:0] vec_addr;
  logic                     start_valid;
  logic         [      1:0] start_slot;
  logic                     end_valid;
  logic         [      1:0] end_slot;
  sit_kb_leaf_t             leaf;

  always_comb begin
    vec_wdata              = '0;
    vec_wdata.tag          = load_q.tag;
    vec_wdata.perm         = load_q.perm;
    vec_wdata.soft_en      = load_q.soft_en;
    vec_wdata.n_levels     = load_q.n_levels;
    vec_wdata.pam_bits     = level_bits;
    vec_wdata.clip_metric  = load_q.clip_metric;
    vec_wdata.release_time = load_time_q + TIME_W'(L_KB);
  end

  // Events of the next cycle. The live bit of a starting or ending frame
  // is not written around its event, because the frames written and
  // cleared then lie far from it.
  assign vec_read_next = frame_event(now_q, VEC_READ_OFFSET - 1'b1);
  assign start_next    = frame_event(now_q, START_OFFSET - 1'b1);
  assign end_next      = frame_event(now_q, END_OFFSET - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_en      <= 1'b0;
      vec_we      <= 1'b0;
      start_valid <= 1'b0;
      end_valid   <= 1'b0;
    end else begin
      vec_en      <= write_next || vec_read_next.hit;
      vec_we      <= write_next;
      start_valid <= start_next.hit && live_q[start_next.frame[ADDR_W-1:0]];
      end_valid   <= end_next.hit && live_q[end_next.frame[ADDR_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    vec_addr    <= write_next ? load_frame_next : vec_read_next.frame[ADDR_W-1:0];
    start_slot  <= start_next.frame[1:0];
    end_slot    <= end_next.frame[1:0];
  end

  sit_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(VEC_W)
  ) u_vec (
      .clk  (clk),
      .en   (vec_en),
      .we   (vec_we),
      .addr (vec_addr),
      .wdata(VEC_W'(vec_wdata)),
      .rdata(vec_rdata)
  );

  assign leaf.path = surv_path[KB_STAGES-1];
  assign leaf.ped  = surv_ped[KB_STAGES-1];

  sit_kbest_leaf #(
      .res_t(res_t)
  ) u_leaf (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle_i      (cycle_i),
      .labels_i     (labels_i),
      .start_valid_i(start_valid),
      .start_slot_i (start_slot),
      .start_i      (sit_kb_vec_t'(vec_rdata)),
      .leaf_valid_i (surv_valid[KB_STAGES-1]),
      .leaf_slot_i  (surv_set[KB_STAGES-1][1:0]),
      .leaf_i       (leaf),
      .end_valid_i  (end_valid),
      .end_slot_i   (end_slot),
      .res_valid_o  (res_valid_o),
      .res_ready_i  (res_ready_i),
      .res_o        (res_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_i |-> busy_q == '0);
  a_write_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_now |-> ADDR_W'(write_addr - cycle_i[ADDR_W+3:4]) inside {[2 : 5]});
  a_root_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) root_valid |-> busy_q != '0);
  a_vec_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_next && vec_read_next.hit));
  a_start_live_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_next.hit |->
                   !(clear_q && clear_frame_q == start_next.frame[ADDR_W-1:0]) &&
                   !(write_now && write_addr == start_next.frame[ADDR_W-1:0]));
  a_end_live_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_next.hit |->
                   !(clear_q && clear_frame_q == end_next.frame[ADDR_W-1:0]) &&
                   !(write_now && write_addr == end_next.frame[ADDR_W-1:0]));
  // Leaves of a slot come only between its start and its end
  logic [KB_SLOTS-1:0] started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      if (end_valid) started_q[end_slot] <= 1'b0;
      if (start_valid) started_q[start_slot] <= 1'b1;
    end
  end

  a_leaf_in_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
                   surv_valid[KB_STAGES-1] |-> started_q[surv_set[KB_STAGES-1][1:0]]);
  a_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_valid |-> !started_q[start_slot] ||
                   (end_valid && end_slot == start_slot));

  // A result falls due at its release time, and the previous result of the
  // lane must have left by then
  logic        [KB_SLOTS-1:0]             due_valid_q;
  logic        [KB_SLOTS-1:0][TIME_W-1:0] due_time_q;
  /* verilator lint_off UNUSEDSIGNAL */
  sit_kb_vec_t                            start_vec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_vec = sit_kb_vec_t'(vec_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < KB_SLOTS; slot++) begin
        if (due_valid_q[slot] && cycle_i == due_time_q[slot]) due_valid_q[slot] <= 1'b0;
      end
      if (start_valid) begin
        due_valid_q[start_slot] <= 1'b1;
        due_time_q[start_slot]  <= start_vec.release_time;
      end
    end
  end

  for (genvar slot = 0; slot < KB_SLOTS; slot++) begin : g_due
    a_previous_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
                     due_valid_q[slot] && cycle_i + 1 == due_time_q[slot] |->
                     !res_valid_o || (res_ready_i && res_o.beat == 2'(RESULT_BEATS - 1)));
    a_end_before_release :
    assert property (@(posedge clk) disable iff (!rst_n)
                     end_valid && end_slot == 2'(slot) |->
                     due_valid_q[slot] && $signed(
        due_time_q[slot] - cycle_i
    ) >= 8);
  end
`endif

endmodule
