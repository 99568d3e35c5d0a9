// ============================================================================
// sit_qrd_sort.sv : Column norms and stable sort of the QR unit
// ============================================================================

module sit_qrd_sort
  import sit_pkg::*;
#(
    parameter int unsigned NUM_BUF = 6,

    localparam int unsigned BUF_IDX_W = $clog2(NUM_BUF),
    localparam int unsigned COL_W     = $clog2(STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // Accepted column beat, masked
    input logic                                    col_valid_i,
    input logic [BUF_IDX_W-1:0]                    col_buf_i,
    input logic [    COL_W-1:0]                    col_idx_i,
    input logic                                    col_last_i,
    input logic [ ANTENNAS-1:0][1:0][SAMPLE_W-1:0] col_i,
    input logic [ STREAM_W-1:0]                    n_streams_i,
    input logic                                    mmse_i,
    input logic [ SIGMA2_W-1:0]                    sigma2_i,

    // Order of a finished matrix
    output logic                             done_valid_o,
    output logic [BUF_IDX_W-1:0]             done_buf_o,
    output logic [  STREAMS-1:0][PERM_W-1:0] perm_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned SQUARE_W = 31;
  localparam int unsigned PART_W = 33;
  localparam int unsigned NORM_W = 35;
  localparam int unsigned BUF_ENTRIES = 1 << BUF_IDX_W;

  // ==========================================================================
  // Norms
  // ==========================================================================

  logic [  STREAMS-1:0][NORM_W-1:0]               buf_norm     [BUF_ENTRIES];
  logic [ STREAM_W-1:0]                           buf_n_streams[BUF_ENTRIES];

  logic                                           norm1_valid;
  logic [BUF_IDX_W-1:0]                           norm1_buf;
  logic [    COL_W-1:0]                           norm1_col;
  logic                                           norm1_last;
  logic [ ANTENNAS-1:0][       1:0][SQUARE_W-1:0] norm1_square;
  logic [   NORM_W-1:0]                           norm1_sigma;
  logic                                           norm2_valid;
  logic [BUF_IDX_W-1:0]                           norm2_buf;
  logic [    COL_W-1:0]                           norm2_col;
  logic                                           norm2_last;
  logic [          3:0][PART_W-1:0]               norm2_part;
  logic [   NORM_W-1:0]                           norm2_sigma;
  logic                                           sort_valid;
  logic [BUF_IDX_W-1:0]                           sort_buf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm1_valid <= 1'b0;
      norm2_valid <= 1'b0;
      sort_valid  <= 1'b0;
    end else begin
      norm1_valid <= col_valid_i;
      norm2_valid <= norm1_valid;
      sort_valid  <= norm2_valid && norm2_last;
    end
  end

  always_ff @(posedge clk) begin
    // Squares
    if (col_valid_i) begin
      norm1_buf  <= col_buf_i;
      norm1_col  <= col_idx_i;
      norm1_last <= col_last_i;
      for (int i = 0; i < ANTENNAS; i++) begin
        for (int part = 0; part < 2; part++) begin
          norm1_square[i][part] <= SQUARE_W'($signed(col_i[i][part]) * $signed(col_i[i][part]));
        end
      end
      if (mmse_i && (32'(col_idx_i) < 32'(n_streams_i))) begin
        norm1_sigma <= NORM_W'(sigma2_i) << 8;
      end else begin
        norm1_sigma <= '0;
      end
      if (col_idx_i == '0) buf_n_streams[col_buf_i] <= n_streams_i;
    end

    // Partial sums
    if (norm1_valid) begin
      norm2_buf   <= norm1_buf;
      norm2_col   <= norm1_col;
      norm2_last  <= norm1_last;
      norm2_sigma <= norm1_sigma;
      for (int p = 0; p < 4; p++) begin
        norm2_part[p] <= PART_W'(norm1_square[2*p][0]) + PART_W'(norm1_square[2*p][1])
            + PART_W'(norm1_square[2*p+1][0]) + PART_W'(norm1_square[2*p+1][1]);
      end
    end

    // Norm
    if (norm2_valid) begin
      buf_norm[norm2_buf][norm2_col] <= NORM_W'(norm2_part[0]) + NORM_W'(norm2_part[1])
          + NORM_W'(norm2_part[2]) + NORM_W'(norm2_part[3]) + norm2_sigma;
    end
    if (norm2_valid && norm2_last) sort_buf <= norm2_buf;
  end

  // ==========================================================================
  // Stable sort
  // ==========================================================================

  // Ascending, unused streams last in index order. Stream i goes before
  // stream j > i when its key is not larger. The norm of an unused stream is
  // left out of its key, because a four-column matrix never writes the norms
  // of columns 4 to 7 and they hold those of an older matrix.
  logic                              rank_valid;
  logic [BUF_IDX_W-1:0]              rank_buf;
  logic [  STREAMS-1:0][STREAMS-1:0] rank_before;
  logic [  STREAMS-1:0][STREAMS-1:0] sort_before;
  logic [  STREAMS-1:0][ PERM_W-1:0] sort_perm;

  always_comb begin
    logic [STREAMS-1:0][NORM_W:0] key;
    for (int j = 0; j < STREAMS; j++) begin
      if (32'(j) >= 32'(buf_n_streams[sort_buf])) key[j] = {1'b1, {NORM_W{1'b0}}};
      else key[j] = {1'b0, buf_norm[sort_buf][j]};
    end
    sort_before = '0;
    for (int i = 0; i < STREAMS; i++) begin
      for (int j = i + 1; j < STREAMS; j++) sort_before[i][j] = (key[i] <= key[j]);
    end
  end

  always_comb begin
    logic [STREAMS-1:0][PERM_W-1:0] rank;
    for (int j = 0; j < STREAMS; j++) begin
      rank[j] = '0;
      for (int i = 0; i < STREAMS; i++) begin
        if (i < j && rank_before[i][j]) rank[j] = rank[j] + 1'b1;
        if (i > j && !rank_before[j][i]) rank[j] = rank[j] + 1'b1;
      end
    end
    sort_perm = '0;
    for (int j = 0; j < STREAMS; j++) sort_perm[rank[j]] = PERM_W'(j);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_valid <= 1'b0;
    end else begin
      rank_valid <= sort_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sort_valid) begin
      rank_buf    <= sort_buf;
      rank_before <= sort_before;
    end
  end

  assign done_valid_o = rank_valid;
  assign done_buf_o   = rank_buf;
  assign perm_o       = sort_perm;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  function automatic logic perm_valid(input logic [STREAMS-1:0][PERM_W-1:0] perm,
                                      input logic [STREAM_W-1:0] used);
    logic [STREAMS-1:0] seen;
    logic               ordered;
    seen    = '0;
    ordered = 1'b1;
    for (int r = 0; r < STREAMS; r++) begin
      seen[perm[r]] = 1'b1;
      ordered = ordered && ((32'(r) < 32'(used)) == (32'(perm[r]) < 32'(used)));
    end
    return ordered && (&seen);
  endfunction

  // Every stream takes one rank, and the used streams take the first ones
  a_perm_valid :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid_o |-> perm_valid(
      perm_o, buf_n_streams[rank_buf]
  ));
`endif

endmodule
