// ============================================================================
// sit_llr.sv : Oldest-slot result arbiter and hard-output LLRs
// ============================================================================

module sit_llr
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG   = SIT_CFG_DEFAULT,
    parameter type      res_t = sit_result_t,
    parameter type      out_t = sit_llr_beat_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  sit_desc_full_t [              1:0] applied_desc_i,
    input  logic           [CFG.NUM_ENGINES:0] res_valid_i,
    output logic           [CFG.NUM_ENGINES:0] res_ready_o,
    input  res_t           [CFG.NUM_ENGINES:0] res_i,
    output logic                               out_valid_o,
    input  logic                               out_ready_i,
    output out_t                               out_o,
    output sit_events_t                        events_o
);

  localparam int unsigned PORTS = CFG.NUM_ENGINES + 1;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned OUT_W = $bits(out_t);
  localparam int unsigned LANE_W = BITS_PER_STR * LLR_W;

  typedef logic [1:0] stream_t;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic [   PORTS-1:0]            offer;
  logic [   PORTS-1:0]            offer_q;
  logic [   PORTS-1:0][PORTS-1:0] precede;
  logic [   PORTS-1:0][PORTS-1:0] precede_q;
  logic [   PORTS-1:0]            winner;
  logic [   PORTS-1:0]            grant_q;
  logic                           busy_q;
  logic [         1:0]            beat_count_q;
  logic [   PORTS-1:0]            taken_port;
  logic                           taken;
  logic                           last_taken;
  logic                           grant;
  logic [CREDIT_W-1:0]            credits_q;
  logic                           credit_free;
  logic                           out_pop;

  // Pairwise slot order, ties to the lower port
  always_comb begin
    precede = '0;
    for (int unsigned i = 0; i < PORTS; i++) begin
      offer[i]      = res_valid_i[i] && (res_i[i].beat == 2'd0);
      precede[i][i] = 1'b1;
      for (int unsigned j = i + 1; j < PORTS; j++) begin
        logic [SLOT_W-1:0] difference;
        difference    = res_i[i].head.tag.slot - res_i[j].head.tag.slot;
        precede[i][j] = (difference == '0) || difference[SLOT_W-1];
        precede[j][i] = !precede[i][j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q   <= '0;
      precede_q <= '0;
    end else begin
      offer_q   <= offer;
      precede_q <= precede;
    end
  end

  // Candidate that precedes every other candidate
  always_comb begin
    for (int unsigned i = 0; i < PORTS; i++) begin
      winner[i] = offer_q[i] && (&(precede_q[i] | ~offer_q));
    end
  end

  assign credit_free = (credits_q != '0);
  assign taken_port  = res_valid_i & res_ready_o;
  assign taken       = |taken_port;
  assign last_taken  = taken && (beat_count_q == 2'd3);
  assign grant       = (!busy_q || last_taken) && credit_free && (|winner);
  assign res_ready_o = busy_q ? grant_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      grant_q      <= '0;
      beat_count_q <= '0;
    end else begin
      if (grant) begin
        busy_q       <= 1'b1;
        grant_q      <= winner;
        beat_count_q <= '0;
      end else if (last_taken) begin
        busy_q       <= 1'b0;
        grant_q      <= '0;
        beat_count_q <= '0;
      end else if (taken) begin
        beat_count_q <= beat_count_q + 2'd1;
      end
    end
  end

  // Output queue places, held from grant to hand-over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(QUEUE_DEPTH);
    end else begin
      case ({
        grant, out_pop
      })
        2'b10:   credits_q <= credits_q - 1'b1;
        2'b01:   credits_q <= credits_q + 1'b1;
        default: credits_q <= credits_q;
      endcase
    end
  end

  // ==========================================================================
  // Stage 0: beat register
  // ==========================================================================

  typedef struct packed {
    sit_tag_t                        tag;
    logic [STREAMS-1:0][1:0]         perm;
    logic [LEVELS-1:0][PT_IDX_W-1:0] ml_idx;
    logic                            erasure;
    logic                            no_leaf;
    logic                            deadline_stop;
    logic                            budget_stop;
  } head_t;

  // cbar, lambda_ml and passes are left for soft output
  // verilator lint_off UNUSEDSIGNAL
  res_t    taken_beat;
  // verilator lint_on UNUSEDSIGNAL
  head_t   head_q;
  logic    valid0_q;
  stream_t stream0_q;

  always_comb begin
    taken_beat = '0;
    for (int unsigned i = 0; i < PORTS; i++) begin
      if (grant_q[i]) taken_beat = res_t'(taken_beat | res_i[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid0_q  <= 1'b0;
      stream0_q <= '0;
    end else begin
      valid0_q  <= taken;
      stream0_q <= beat_count_q;
    end
  end

  // The head repeats on every beat, so only beat 0 loads it
  always_ff @(posedge clk) begin
    if (taken && (beat_count_q == 2'd0)) begin
      head_q.tag           <= taken_beat.head.tag;
      head_q.perm          <= taken_beat.head.perm;
      head_q.ml_idx        <= taken_beat.head.ml_idx;
      head_q.erasure       <= taken_beat.head.erasure;
      head_q.no_leaf       <= taken_beat.head.no_leaf;
      head_q.deadline_stop <= taken_beat.head.deadline_stop;
      head_q.budget_stop   <= taken_beat.head.budget_stop;
    end
  end

  // ==========================================================================
  // Stage 1: sorted position, point indices, bits per axis
  // ==========================================================================

  logic     [         2:0] streams1;
  logic     [  CLIP_W-1:0] clip1;
  logic                    found1;
  logic     [PT_IDX_W-1:0] index_i1;
  logic     [PT_IDX_W-1:0] index_q1;
  sit_mod_e                modulation1;
  logic                    zero1;
  logic     [   LLR_W-1:0] positive1;

  logic                    valid1_q;
  stream_t                 stream1_q;
  logic                    desc_slot1_q;
  logic     [PT_IDX_W-1:0] index_i1_q;
  logic     [PT_IDX_W-1:0] index_q1_q;
  logic     [         2:0] bits_i1_q;
  logic     [         2:0] bits_q1_q;
  logic                    zero1_q;
  logic     [   LLR_W-1:0] positive1_q;
  logic     [   LLR_W-1:0] negative1_q;

  assign streams1    = applied_desc_i[head_q.tag.desc_slot].desc.n_streams;
  assign clip1       = applied_desc_i[head_q.tag.desc_slot].desc.llr_clip;
  assign modulation1 = applied_desc_i[head_q.tag.desc_slot].desc.modulation[stream0_q];
  assign positive1   = LLR_W'(clip1);

  always_comb begin
    found1   = 1'b0;
    index_i1 = '0;
    index_q1 = '0;
    for (int p = STREAMS - 1; p >= 0; p--) begin
      if ((3'(p) < streams1) && (head_q.perm[p] == stream0_q)) begin
        found1   = 1'b1;
        index_i1 = head_q.ml_idx[2*p+1];
        index_q1 = head_q.ml_idx[2*p];
      end
    end
  end

  assign zero1 = head_q.erasure || head_q.no_leaf || !found1 || (3'(stream0_q) >= streams1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid0_q) begin
      stream1_q    <= stream0_q;
      desc_slot1_q <= head_q.tag.desc_slot;
      index_i1_q   <= index_i1;
      index_q1_q   <= index_q1;
      bits_i1_q    <= pam_bits_i(modulation1);
      bits_q1_q    <= pam_bits_q(modulation1);
      zero1_q      <= zero1;
      positive1_q  <= positive1;
      negative1_q  <= -positive1;
    end
  end

  // Beat flags, taken with the last stream before the next head arrives
  sit_tag_t tag_q;
  logic     erasure_q;
  logic     early_stop_q;

  always_ff @(posedge clk) begin
    if (valid0_q && (stream0_q == 2'd3)) begin
      tag_q        <= head_q.tag;
      erasure_q    <= head_q.erasure || head_q.no_leaf;
      early_stop_q <= head_q.deadline_stop || head_q.budget_stop;
    end
  end

  // ==========================================================================
  // Stage 2: label look-up
  // ==========================================================================

  function automatic logic [MAX_PAM_BITS-1:0] label_of(input logic [LABEL_BITS-1:0] labels,
                                                       input logic [2:0] bits,
                                                       input logic [PT_IDX_W-1:0] index);
    logic [MAX_PAM_BITS-1:0] label;
    label = '0;
    for (int unsigned width = 1; width <= MAX_PAM_BITS; width++) begin
      for (int unsigned point = 0; point < (1 << width); point++) begin
        if ((bits == 3'(width)) &&
            ((index & PT_IDX_W'((1 << width) - 1)) == PT_IDX_W'(point))) begin
          for (int unsigned position = 0; position < width; position++) begin
            label[position] = labels[label_offset(3'(width))+width*point+position];
          end
        end
      end
    end
    return label;
  endfunction

  logic    [  LABEL_BITS-1:0] table_i2;
  logic    [  LABEL_BITS-1:0] table_q2;
  logic    [MAX_PAM_BITS-1:0] label_i2;
  logic    [MAX_PAM_BITS-1:0] label_q2;
  logic    [BITS_PER_STR-1:0] label_bits2;
  logic    [BITS_PER_STR-1:0] used2;
  logic    [             3:0] bit_count2;

  logic                       valid2_q;
  stream_t                    stream2_q;
  logic    [BITS_PER_STR-1:0] label_bits2_q;
  logic    [BITS_PER_STR-1:0] used2_q;
  logic    [       LLR_W-1:0] positive2_q;
  logic    [       LLR_W-1:0] negative2_q;

  assign table_i2    = applied_desc_i[desc_slot1_q].desc.label_i;
  assign table_q2    = applied_desc_i[desc_slot1_q].desc.label_q;
  assign label_i2    = label_of(table_i2, bits_i1_q, index_i1_q);
  assign label_q2    = label_of(table_q2, bits_q1_q, index_q1_q);
  assign label_bits2 = BITS_PER_STR'(label_i2) | (BITS_PER_STR'(label_q2) << bits_i1_q);
  assign bit_count2  = 4'(bits_i1_q) + 4'(bits_q1_q);

  always_comb begin
    for (int unsigned position = 0; position < BITS_PER_STR; position++) begin
      used2[position] = !zero1_q && (4'(position) < bit_count2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1_q) begin
      stream2_q     <= stream1_q;
      label_bits2_q <= label_bits2;
      used2_q       <= used2;
      positive2_q   <= positive1_q;
      negative2_q   <= negative1_q;
    end
  end

  // ==========================================================================
  // Stage 3: LLR bytes and beat assembly
  // ==========================================================================

  logic [BITS_PER_STR-1:0][ LLR_W-1:0] lane3;
  logic [             2:0][LANE_W-1:0] lanes_q;
  out_t                                beat3;
  logic                                push;
  logic                                push_ready;
  logic [    CREDIT_W-1:0]             queue_count;
  logic [       OUT_W-1:0]             queue_data;

  always_comb begin
    for (int unsigned position = 0; position < BITS_PER_STR; position++) begin
      if (!used2_q[position]) begin
        lane3[position] = '0;
      end else if (label_bits2_q[position]) begin
        lane3[position] = negative2_q;
      end else begin
        lane3[position] = positive2_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid2_q && (stream2_q != 2'd3)) lanes_q[stream2_q] <= lane3;
  end

  always_comb begin
    beat3            = '0;
    beat3.tag        = tag_q;
    beat3.erasure    = erasure_q;
    beat3.early_stop = early_stop_q;
    beat3.llr        = {lane3, lanes_q[2], lanes_q[1], lanes_q[0]};
  end

  assign push = valid2_q && (stream2_q == 2'd3);

  sit_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (beat3),
      .out_valid(out_valid_o),
      .out_ready(out_ready_i),
      .out_data (queue_data),
      .count    (queue_count)
  );

  assign out_o   = out_t'(queue_data);
  assign out_pop = out_valid_o && out_ready_i;

  // ==========================================================================
  // Events
  // ==========================================================================

  always_comb begin
    events_o             = '0;
    events_o.budget_stop = valid0_q && (stream0_q == 2'd0) && head_q.budget_stop;
    events_o.no_leaf     = valid0_q && (stream0_q == 2'd0) && head_q.no_leaf;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(res_ready_o));

  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> $onehot(winner));

  a_candidate_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (|offer_q) |-> (|winner));

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> taken_beat.beat == beat_count_q);

  a_four_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   taken && (beat_count_q == 2'd0) |=> taken ##1 taken ##1 taken);

  a_granted_offers :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> taken);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);

  a_queue_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(queue_count) + 32'(credits_q) <= QUEUE_DEPTH);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits_q <= CREDIT_W'(QUEUE_DEPTH));

  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    a_result_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     res_valid_i[port] && !res_ready_o[port] |=>
                     res_valid_i[port] && $stable(
        res_i[port]
    ));
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));
`endif

endmodule
