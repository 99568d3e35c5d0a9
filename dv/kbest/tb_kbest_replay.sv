// ============================================================================
// tb_kbest_replay.sv : Replay of expected lane results, checks the bench
// ============================================================================

module tb_kbest_replay
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG    = SIT_CFG_DEFAULT,
    parameter type      load_t = sit_ctx_load_t,
    parameter type      res_t  = sit_result_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic        [        TIME_W-1:0]   cycle_i,
    input  logic                               load_valid_i,
    input  logic        [     KB_LANE_W-1:0]   load_lane_i,
    input  load_t                              load_i,
    input  sit_labels_t [               1:0]   labels_i,
    output logic        [ CFG.NUM_LANES-1:0]   lane_free_o,
    output logic        [ CFG.NUM_LANES-1:0]   res_valid_o,
    input  logic        [ CFG.NUM_LANES-1:0]   res_ready_i,
    output res_t        [ CFG.NUM_LANES-1:0]   res_o
);

  localparam int unsigned LANES = CFG.NUM_LANES;
  localparam int unsigned LOAD_W = $bits(load_t);
  localparam int unsigned RES_W = $bits(res_t);
  localparam int unsigned MAX_VECTORS = 2048;
  localparam int unsigned DEPTH = 128;

  logic [LOAD_W-1:0] loads   [    MAX_VECTORS];
  logic [ RES_W-1:0] expected[4 * MAX_VECTORS];
  int unsigned       num_vectors;

  // Faults for the bench's own check: 1 late offer, 2 wrong cbar entry,
  // 3 lane free one cycle early, 4 results kept over a reset, 5 valid
  // dropped for a cycle after beat 1
  int unsigned       fault;

  initial begin
    string dir;
    int fd;
    logic [LOAD_W-1:0] load_word;
    logic [RES_W-1:0] res_word;
    int unsigned count;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir missing");
    if (!$value$plusargs("replay_fault=%d", fault)) fault = 0;
    fd = $fopen({dir, "/loads.hex"}, "r");
    num_vectors = 0;
    while (fd != 0 && !$feof(fd)) begin
      if ($fscanf(fd, "%h\n", load_word) != 1) continue;
      loads[num_vectors] = load_word;
      num_vectors++;
    end
    fd = $fopen({dir, "/expect.hex"}, "r");
    count = 0;
    while (fd != 0 && !$feof(fd)) begin
      if ($fscanf(fd, "%h\n", res_word) != 1) continue;
      expected[count] = res_word;
      count++;
    end
  end

  int unsigned time_now;
  int unsigned since_load[LANES];
  int unsigned queue_vector[LANES][DEPTH];
  int unsigned queue_due[LANES][DEPTH];
  int unsigned queue_head[LANES];
  int unsigned queue_count[LANES];
  int unsigned beat[LANES];
  logic        held[LANES];

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_free_o[lane] = (since_load[lane] >= ((fault == 3) ? 14 : 15))
          && !(load_valid_i && load_lane_i == KB_LANE_W'(lane));
      res_valid_o[lane] = (queue_count[lane] != 0)
          && (time_now >= queue_due[lane][queue_head[lane]] + ((fault == 1) ? 1 : 0))
          && !(fault == 5 && beat[lane] == 2 && !held[lane]);
      res_o[lane] = res_valid_o[lane]
          ? res_t'(expected[4*queue_vector[lane][queue_head[lane]]+beat[lane]]) : '0;
      if (fault == 2 && res_valid_o[lane] && queue_vector[lane][queue_head[lane]] == 7) begin
        res_o[lane].cbar[3] = res_o[lane].cbar[3] ^ 40'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now <= (fault == 4) ? time_now : 0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        since_load[lane] <= 15;
        held[lane]       <= 1'b0;
        if (fault != 4) begin
          queue_head[lane]  <= 0;
          queue_count[lane] <= 0;
          beat[lane]        <= 0;
        end
      end
    end else begin
      time_now <= time_now + 1;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        int unsigned count;
        count = queue_count[lane];
        since_load[lane] <= (since_load[lane] < 15) ? since_load[lane] + 1 : 15;
        held[lane] <= (beat[lane] == 2);
        if (res_valid_o[lane] && res_ready_i[lane]) begin
          if (beat[lane] == 3) begin
            beat[lane]       <= 0;
            queue_head[lane] <= (queue_head[lane] + 1) % DEPTH;
            count--;
          end else begin
            beat[lane] <= beat[lane] + 1;
          end
        end
        if (load_valid_i && load_lane_i == KB_LANE_W'(lane)) begin
          int unsigned index;
          index = 0;
          for (int unsigned v = 0; v < num_vectors; v++) begin
            if (loads[v] == LOAD_W'(load_i)) index = v;
          end
          since_load[lane] <= 1;
          queue_vector[lane][(queue_head[lane]+queue_count[lane])%DEPTH] <= index;
          queue_due[lane][(queue_head[lane]+queue_count[lane])%DEPTH] <= time_now + L_KB;
          count++;
        end
        queue_count[lane] <= count;
      end
    end
  end

endmodule
