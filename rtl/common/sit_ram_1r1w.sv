// ============================================================================
// sit_ram_1r1w.sv : One-read one-write RAM wrapper, register files
// ============================================================================

module sit_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  localparam int unsigned MAX_FLOP = 4096;
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = (DEPTH > 64) ? 128 : 64;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= MAX_FLOP) begin : g_flops

    logic [WIDTH-1:0] words[DEPTH];

    // Read-first: a read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (wr_en) words[wr_addr] <= wr_data;
      if (rd_en) rd_data <= words[rd_addr];
    end

  end else begin : g_macros

    logic [           ROWS-1:0][COLUMNS*MACRO_W-1:0] row_data;
    logic [COLUMNS*MACRO_W-1:0]                      wide_wdata;
    logic [          ROW_W-1:0]                      rd_row;
    logic [          ROW_W-1:0]                      wr_row;

    assign wide_wdata = (COLUMNS * MACRO_W)'(wr_data);

    // A single row needs no read select. A register there would be unknown
    // until the first read and could point past the row array.
    if (ROWS > 1) begin : g_row_sel
      logic [ROW_W-1:0] rd_row_q;

      assign rd_row = ROW_W'(rd_addr >> MACRO_A);
      assign wr_row = ROW_W'(wr_addr >> MACRO_A);

      always_ff @(posedge clk) begin
        if (rd_en) rd_row_q <= rd_row;
      end

      assign rd_data = WIDTH'(row_data[rd_row_q]);
    end else begin : g_one_row
      assign rd_row  = '0;
      assign wr_row  = '0;
      assign rd_data = WIDTH'(row_data[0]);
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_D == 128) begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en && (rd_row == ROW_W'(row))),
              .raddr_in (MACRO_A'(rd_addr)),
              .rdata_out(row_data[row][column*MACRO_W+:MACRO_W]),
              .wen_in   (wr_en && (wr_row == ROW_W'(row))),
              .waddr_in (MACRO_A'(wr_addr)),
              .wdata_in (wide_wdata[column*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en && (rd_row == ROW_W'(row))),
              .raddr_in (MACRO_A'(rd_addr)),
              .rdata_out(row_data[row][column*MACRO_W+:MACRO_W]),
              .wen_in   (wr_en && (wr_row == ROW_W'(row))),
              .waddr_in (MACRO_A'(wr_addr)),
              .wdata_in (wide_wdata[column*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end
    end

  end

endmodule
