// ============================================================================
// sit_chmem.sv : Two channel banks of Q^H rows and R records
// ============================================================================

module sit_chmem
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG  = SIT_CFG_DEFAULT,
    parameter type      wr_t = sit_qrd_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         wr_valid_i,
    output logic                         wr_ready_o,
    input  wr_t                          wr_i,
    input  logic                         qh_rd_en_i,
    input  logic                         qh_rd_bank_i,
    input  logic        [      SC_W-1:0] qh_rd_sc_i,
    input  logic        [ROW_PAIR_W-1:0] qh_rd_row_i,
    output logic        [2*S_DATA_W-1:0] qh_rd_data_o,
    output logic                         qh_rd_sc_valid_o,
    input  logic                         rrec_rd_en_i,
    input  logic                         rrec_rd_bank_i,
    input  logic        [      SC_W-1:0] rrec_rd_sc_i,
    output sit_rrec_t                    rrec_rd_data_o,
    output logic                         rrec_rd_sc_valid_o,
    input  logic                         upload_start_i,
    input  sit_shape_t                   upload_shape_i,
    output sit_shape_t                   active_shape_o,
    output logic                         target_bank_o,
    output sit_bank_e                    target_state_o,
    input  logic                         flip_i,
    output logic                         active_bank_o,
    output logic                         active_complete_o,
    output logic                         wr_busy_o,
    output sit_bank_e   [           1:0] bank_state_o,
    input  logic                         vec_inc_valid_i,
    input  logic                         vec_inc_bank_i,
    input  logic                         vec_dec_valid_i,
    input  logic                         vec_dec_bank_i,
    output sit_events_t                  events_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned SUBCARRIERS = CFG.NUM_SUBCARRIERS;
  localparam int unsigned SC_ADDR_W = $clog2(SUBCARRIERS);
  localparam int unsigned ROWS_PER_WORD = 2;
  localparam int unsigned PAIRS = STREAMS / ROWS_PER_WORD;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned QH_WORD_W = ROWS_PER_WORD * S_DATA_W;
  localparam int unsigned QH_DEPTH = SUBCARRIERS * PAIRS;
  localparam int unsigned QH_ADDR_W = $clog2(QH_DEPTH);
  localparam int unsigned RREC_W = $bits(sit_rrec_t);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PAIR_LAST = PAIRS - 1;

  // ==========================================================================
  // Write sequencer
  // ==========================================================================

  // The end_only bit of a result in write is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  wr_t               write_buffer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              write_busy;
  logic [PAIR_W-1:0] write_pair;
  logic              write_take;
  logic              token_take;
  logic              write_done;
  logic [  SC_W-1:0] write_sc;
  logic              write_bank;

  assign wr_ready_o = !write_busy;
  assign wr_busy_o  = write_busy;
  assign write_take = wr_valid_i && wr_ready_o && !wr_i.end_only;
  assign token_take = wr_valid_i && wr_ready_o && wr_i.end_only;
  assign write_done = write_busy && (write_pair == PAIR_W'(PAIR_LAST));
  assign write_sc   = write_buffer.subcarrier;
  assign write_bank = write_buffer.bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy <= 1'b0;
    end else if (write_take) begin
      write_busy <= 1'b1;
    end else if (write_done) begin
      write_busy <= 1'b0;
    end
  end

  // The pair count is cleared and the result loaded in every idle cycle,
  // without reset, so that neither the write inputs nor the reset reach
  // them. In layout those paths crossed the macros and missed the clock.
  always_ff @(posedge clk) begin
    if (!write_busy || write_done) begin
      write_pair <= '0;
    end else begin
      write_pair <= write_pair + 1'b1;
    end
  end

  // Result payload
  always_ff @(posedge clk) begin
    if (!write_busy) write_buffer <= wr_i;
  end

  // ==========================================================================
  // Bank control
  // ==========================================================================

  sit_bank_e  [1:0]                  state;
  sit_shape_t [1:0]                  shape;
  logic                              active;
  logic       [1:0]                  complete;
  logic       [1:0][SUBCARRIERS-1:0] sc_valid;
  logic       [1:0][    COUNT_W-1:0] outstanding;
  logic                              target;
  logic       [1:0]                  end_seen;
  logic       [1:0]                  drained;

  assign target            = !active;
  assign target_bank_o     = target;
  assign target_state_o    = state[target];
  assign active_bank_o     = active;
  assign active_complete_o = complete[active];
  assign active_shape_o    = shape[active];
  assign bank_state_o      = state;
  assign events_o          = '0;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_control
    assign end_seen[bank] = (token_take && (wr_i.bank == 1'(bank)))
        || (write_done && write_buffer.upload_last && (write_bank == 1'(bank)));
    assign drained[bank] = (state[bank] == BANK_DRAINING) && (outstanding[bank] == '0)
        && !(flip_i && (target == 1'(bank)));
  end

  // Bank states, complete flags and pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= {2{BANK_FREE}};
      active   <= 1'b1;
      complete <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (upload_start_i && (target == 1'(bank))) begin
          state[bank]    <= BANK_LOADING;
          complete[bank] <= 1'b0;
        end
        if (end_seen[bank]) begin
          complete[bank] <= 1'b1;
          if (state[bank] == BANK_LOADING) state[bank] <= BANK_LOADED;
        end
        if (drained[bank]) begin
          state[bank]    <= BANK_FREE;
          complete[bank] <= 1'b0;
        end
        if (flip_i) begin
          if (target == 1'(bank)) state[bank] <= BANK_ACTIVE;
          else if (state[bank] == BANK_ACTIVE) state[bank] <= BANK_DRAINING;
        end
      end
      if (flip_i) active <= target;
    end
  end

  // Stream and antenna counts of each bank's upload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape <= '0;
    end else if (upload_start_i) begin
      shape[target] <= upload_shape_i;
    end
  end

  // Subcarrier valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if ((upload_start_i && (target == 1'(bank))) || drained[bank]) begin
          sc_valid[bank] <= '0;
        end else if (write_done && (write_bank == 1'(bank))) begin
          sc_valid[bank][SC_ADDR_W'(write_sc)] <= 1'b1;
        end
      end
    end
  end

  // Outstanding vectors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        case ({
          vec_inc_valid_i && (vec_inc_bank_i == 1'(bank)),
          vec_dec_valid_i && (vec_dec_bank_i == 1'(bank))
        })
          2'b10:   outstanding[bank] <= outstanding[bank] + 1'b1;
          2'b01:   outstanding[bank] <= outstanding[bank] - 1'b1;
          default: outstanding[bank] <= outstanding[bank];
        endcase
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [          1:0]                qh_write;
  logic [          1:0]                qh_read;
  logic [          1:0]                rrec_write;
  logic [          1:0]                rrec_read;
  logic [          1:0][QH_WORD_W-1:0] qh_data;
  logic [          1:0][   RREC_W-1:0] rrec_data;
  logic [QH_ADDR_W-1:0]                qh_write_addr;
  logic [QH_ADDR_W-1:0]                qh_read_addr;
  logic                                qh_read_bank_q;
  logic                                rrec_read_bank_q;

  assign qh_write_addr = {SC_ADDR_W'(write_sc), write_pair};
  assign qh_read_addr  = {SC_ADDR_W'(qh_rd_sc_i), qh_rd_row_i};

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign qh_write[bank]   = write_busy && (write_bank == 1'(bank));
    assign qh_read[bank]    = qh_rd_en_i && (qh_rd_bank_i == 1'(bank));
    assign rrec_write[bank] = qh_write[bank] && (write_pair == '0);
    assign rrec_read[bank]  = rrec_rd_en_i && (rrec_rd_bank_i == 1'(bank));

    // Rows 2p and 2p+1 share a word, the even row in the low half
    sit_ram_sp #(
        .DEPTH(QH_DEPTH),
        .WIDTH(QH_WORD_W)
    ) u_qh_ram (
        .clk  (clk),
        .en   (qh_write[bank] || qh_read[bank]),
        .we   (qh_write[bank]),
        .addr (qh_write[bank] ? qh_write_addr : qh_read_addr),
        .wdata(write_buffer.qh[ROWS_PER_WORD*write_pair+:ROWS_PER_WORD]),
        .rdata(qh_data[bank])
    );

    sit_ram_sp #(
        .DEPTH(SUBCARRIERS),
        .WIDTH(RREC_W)
    ) u_rrec_ram (
        .clk  (clk),
        .en   (rrec_write[bank] || rrec_read[bank]),
        .we   (rrec_write[bank]),
        .addr (rrec_write[bank] ? SC_ADDR_W'(write_sc) : SC_ADDR_W'(rrec_rd_sc_i)),
        .wdata(write_buffer.rrec),
        .rdata(rrec_data[bank])
    );
  end

  // Read bank and valid bit, one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qh_read_bank_q     <= 1'b0;
      rrec_read_bank_q   <= 1'b0;
      qh_rd_sc_valid_o   <= 1'b0;
      rrec_rd_sc_valid_o <= 1'b0;
    end else begin
      if (qh_rd_en_i) begin
        qh_read_bank_q   <= qh_rd_bank_i;
        qh_rd_sc_valid_o <= sc_valid[qh_rd_bank_i][SC_ADDR_W'(qh_rd_sc_i)];
      end
      if (rrec_rd_en_i) begin
        rrec_read_bank_q   <= rrec_rd_bank_i;
        rrec_rd_sc_valid_o <= sc_valid[rrec_rd_bank_i][SC_ADDR_W'(rrec_rd_sc_i)];
      end
    end
  end

  assign qh_rd_data_o   = qh_data[qh_read_bank_q];
  assign rrec_rd_data_o = sit_rrec_t'(rrec_data[rrec_read_bank_q]);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_i
  ));
  a_qh_no_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_busy |-> !(qh_rd_en_i && (qh_rd_bank_i == write_bank)));
  a_rrec_no_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_busy |-> !(rrec_rd_en_i && (rrec_rd_bank_i == write_bank)));
  a_write_open_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_take |-> (state[wr_i.bank] == BANK_LOADING)
                   || ((state[wr_i.bank] == BANK_ACTIVE) && !complete[wr_i.bank]));
  a_qh_sc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qh_rd_en_i |-> (32'(qh_rd_sc_i) < SUBCARRIERS));
  a_rrec_sc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rrec_rd_en_i |-> (32'(rrec_rd_sc_i) < SUBCARRIERS));
  a_write_sc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_take |-> (32'(wr_i.subcarrier) < SUBCARRIERS));
  a_upload_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   upload_start_i |-> (state[target] == BANK_FREE));
  a_no_start_and_flip :
  assert property (@(posedge clk) disable iff (!rst_n) !(upload_start_i && flip_i));

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_assert
    a_count_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (vec_dec_valid_i && (vec_dec_bank_i == 1'(bank))
                      && !(vec_inc_valid_i && (vec_inc_bank_i == 1'(bank))))
                     |-> (outstanding[bank] != '0));
    a_count_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[bank] != '1);
  end
`endif

endmodule
