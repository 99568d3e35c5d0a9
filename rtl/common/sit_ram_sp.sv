// ============================================================================
// sit_ram_sp.sv : Single-port RAM wrapper, macros above 4,096 bits
// ============================================================================

module sit_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned MAX_FLOP = 4096;
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned MACRO_D = (DEPTH > 64) ? 256 : 64;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= MAX_FLOP) begin : g_flops

    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) words[addr] <= wdata;
      if (en && !we) rdata <= words[addr];
    end

  end else begin : g_macros

    logic [           ROWS-1:0][COLUMNS*MACRO_W-1:0] row_data;
    logic [COLUMNS*MACRO_W-1:0]                      wide_wdata;
    logic [          ROW_W-1:0]                      row_sel;

    assign wide_wdata = (COLUMNS * MACRO_W)'(wdata);

    // A single row needs no read select. A register there would be unknown
    // until the first read and could point past the row array.
    if (ROWS > 1) begin : g_row_sel
      logic [ROW_W-1:0] row_sel_q;

      assign row_sel = ROW_W'(addr >> MACRO_A);

      // Read row follows the macro's one-cycle read
      always_ff @(posedge clk) begin
        if (en && !we) row_sel_q <= row_sel;
      end

      assign rdata = WIDTH'(row_data[row_sel_q]);
    end else begin : g_one_row
      assign row_sel = '0;
      assign rdata   = WIDTH'(row_data[0]);
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic               row_en;
      logic [MACRO_A-1:0] row_addr;

      assign row_en   = en && (row_sel == ROW_W'(row));
      assign row_addr = MACRO_A'(addr);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_D == 256) begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (wide_wdata[column*MACRO_W+:MACRO_W]),
              .rd_out (row_data[row][column*MACRO_W+:MACRO_W])
          );
        end else begin : g_64
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (wide_wdata[column*MACRO_W+:MACRO_W]),
              .rd_out (row_data[row][column*MACRO_W+:MACRO_W])
          );
        end
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));
`endif

endmodule
