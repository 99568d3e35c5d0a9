// ============================================================================
// sit_ingress_chan.sv : Upload framing and channel matrix FIFO
// ============================================================================

module sit_ingress_chan
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG    = SIT_CFG_DEFAULT,
    parameter type      chan_t = sit_chan_req_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           beat_valid_i,
    input  logic            [S_DATA_W-1:0] beat_data_i,
    // The kind and sos bits were decoded by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  sit_s_user_t                    beat_user_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sit_qrd_params_t                qrd_params_i,
    input  logic                           target_bank_i,
    input  sit_bank_e                      target_state_i,
    input  logic                           flip_i,
    output logic                           ready_o,
    output logic                           empty_o,
    output logic                           upload_start_o,
    output sit_shape_t                     upload_shape_o,
    output logic                           chan_valid_o,
    input  logic                           chan_ready_i,
    output chan_t                          chan_o,
    output logic                           framing_err_o,
    output logic                           bank_err_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned MATRICES = CFG.CHAN_FIFO_MATRICES;
  localparam int unsigned SLOT_IDX_W = (MATRICES > 1) ? $clog2(MATRICES) : 1;
  localparam int unsigned COUNT_W = $clog2(MATRICES + 1);
  localparam int unsigned SEQ_W = $clog2(2 * MATRICES + 2);
  localparam int unsigned TOKENS = 2;
  localparam int unsigned COLUMNS = STREAMS;
  localparam int unsigned COL_W = $clog2(COLUMNS);
  localparam int unsigned NARROW_LAST = NARROW_STREAMS - 1;
  localparam int unsigned WIDE_LAST = COLUMNS - 1;

  // Last column of a matrix of four or eight columns
  function automatic logic [COL_W-1:0] last_column(input logic wide);
    return wide ? COL_W'(WIDE_LAST) : COL_W'(NARROW_LAST);
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] next_slot(input logic [SLOT_IDX_W-1:0] slot);
    return (slot == SLOT_IDX_W'(MATRICES - 1)) ? '0 : slot + 1'b1;
  endfunction

  // ==========================================================================
  // Upload and matrix state
  // ==========================================================================

  logic                             upload_open;
  logic                             upload_discard;
  logic                             upload_bank;
  logic                             upload_wide;
  sit_qrd_params_t                  upload_params;
  logic                             matrix_active;
  logic            [     COL_W-1:0] matrix_col;
  logic            [     COL_W-1:0] matrix_end;
  logic                             matrix_last;
  logic            [      SC_W-1:0] matrix_sc;

  logic            [SLOT_IDX_W-1:0] read_slot;
  logic            [     COL_W-1:0] read_col;
  logic            [     SEQ_W-1:0] read_seq;
  logic            [   COUNT_W-1:0] stored;
  logic            [SLOT_IDX_W-1:0] fill_slot;
  logic            [  SLOT_IDX_W:0] fill_sum;
  logic            [SLOT_IDX_W-1:0] fill_wrap;
  logic                             slot_free;

  logic            [     COL_W-1:0] column;
  logic                             col_zero;
  logic                             wide_now;
  logic                             begin_wide;
  logic                             in_order;
  logic                             drop_partial;
  logic                             partial_ends;
  logic                             still_open;
  logic                             new_upload;
  logic                             start_ok;
  logic                             begin_matrix;
  logic                             store_col;
  logic                             complete;
  logic                             token_push;
  logic                             framing_err;

  assign column = {beat_user_i.column_hi, beat_user_i.column};
  assign col_zero = (column == '0);

  // Four columns up to four streams, eight above, taken at the first beat
  assign wide_now = (qrd_params_i.n_streams > STREAM_W'(NARROW_STREAMS));
  assign begin_wide = new_upload ? wide_now : upload_wide;
  assign fill_sum = (SLOT_IDX_W + 1)'(read_slot) + (SLOT_IDX_W + 1)'(stored);
  assign fill_wrap = SLOT_IDX_W'(fill_sum - (SLOT_IDX_W + 1)'(MATRICES));
  assign fill_slot = (fill_sum >= (SLOT_IDX_W + 1)'(MATRICES)) ? fill_wrap : SLOT_IDX_W'(fill_sum);

  // Beat classification
  assign in_order = matrix_active && (column == matrix_col);
  assign drop_partial = beat_valid_i && matrix_active && !in_order;
  assign partial_ends = drop_partial && matrix_last;
  assign still_open = upload_open && !partial_ends;
  assign new_upload = beat_valid_i && col_zero && beat_user_i.upload_first;
  assign start_ok = (target_state_i == BANK_FREE);
  assign begin_matrix = beat_valid_i && col_zero && (new_upload || still_open);
  assign complete = beat_valid_i && in_order && (column == matrix_end);

  // Stored only for a started upload
  assign store_col = new_upload ? start_ok
                                : (beat_valid_i && !upload_discard && (begin_matrix || in_order));

  // An open started upload that ends without its last matrix needs a token
  assign token_push = !upload_discard && (partial_ends || (new_upload && still_open));

  assign framing_err = drop_partial
      || (beat_valid_i && col_zero && !new_upload && !still_open)
      || (beat_valid_i && !col_zero && !matrix_active);

  assign upload_start_o = new_upload && start_ok;
  assign upload_shape_o = '{
          n_streams: qrd_params_i.n_streams,
          n_antennas: qrd_params_i.n_antennas
      };
  assign bank_err_o = new_upload && !start_ok;
  assign framing_err_o = framing_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upload_open    <= 1'b0;
      upload_discard <= 1'b0;
      upload_bank    <= 1'b0;
      upload_wide    <= 1'b0;
      matrix_active  <= 1'b0;
      matrix_col     <= '0;
      matrix_end     <= '0;
      matrix_last    <= 1'b0;
      matrix_sc      <= '0;
    end else if (beat_valid_i) begin
      if (partial_ends) upload_open <= 1'b0;
      if (drop_partial) matrix_active <= 1'b0;

      if (new_upload) begin
        upload_open    <= 1'b1;
        upload_discard <= !start_ok;
        upload_bank    <= target_bank_i;
        upload_wide    <= wide_now;
      end

      if (begin_matrix) begin
        matrix_active <= 1'b1;
        matrix_col    <= COL_W'(1);
        matrix_end    <= last_column(begin_wide);
        matrix_last   <= beat_user_i.upload_last;
        matrix_sc     <= beat_user_i.subcarrier;
      end else if (in_order) begin
        matrix_col <= matrix_col + 1'b1;
        if (complete) begin
          matrix_active <= 1'b0;
          if (matrix_last) upload_open <= 1'b0;
        end
      end
    end else if (flip_i && upload_open && (upload_bank != target_bank_i)) begin
      // The bank of the open upload starts to drain, so the rest is dropped
      upload_discard <= 1'b1;
    end
  end

  // Parameters of the upload, no reset
  always_ff @(posedge clk) begin
    if (new_upload) upload_params <= qrd_params_i;
  end

  // ==========================================================================
  // Matrix slots
  // ==========================================================================

  logic            [MATRICES-1:0][COLUMNS-1:0][S_DATA_W-1:0] slot_column;
  logic            [MATRICES-1:0][   SC_W-1:0]               slot_sc;
  logic            [MATRICES-1:0]                            slot_last;
  logic            [MATRICES-1:0]                            slot_bank;
  logic            [MATRICES-1:0][  COL_W-1:0]               slot_end;
  sit_qrd_params_t [MATRICES-1:0]                            slot_params;
  logic                                                      commit;

  assign commit = complete && !upload_discard;

  always_ff @(posedge clk) begin
    if (store_col) slot_column[fill_slot][column] <= beat_data_i;
    if (commit) begin
      slot_sc[fill_slot]     <= matrix_sc;
      slot_last[fill_slot]   <= matrix_last;
      slot_bank[fill_slot]   <= upload_bank;
      slot_end[fill_slot]    <= matrix_end;
      slot_params[fill_slot] <= upload_params;
    end
  end

  // ==========================================================================
  // End tokens
  // ==========================================================================

  logic [ TOKENS-1:0][SEQ_W-1:0] token_seq;
  logic [ TOKENS-1:0]            token_bank;
  logic [        1:0]            token_count;
  logic                          token_head;
  logic                          token_pop;
  logic                          column_pop;
  logic                          matrix_pop;
  logic [        1:0]            token_count_next;
  logic [COUNT_W-1:0]            stored_next;
  logic                          matrix_active_next;
  logic                          upload_discard_next;

  assign token_head = (token_count != '0) && (token_seq[0] == read_seq) && (read_col == '0);
  assign token_pop  = chan_valid_o && chan_ready_i && token_head;
  assign column_pop = chan_valid_o && chan_ready_i && !token_head;
  assign matrix_pop = column_pop && (read_col == slot_end[read_slot]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_count <= '0;
      token_seq   <= '0;
      token_bank  <= '0;
    end else begin
      token_count <= token_count_next;
      if (token_pop) begin
        token_seq[0]  <= token_seq[1];
        token_bank[0] <= token_bank[1];
      end
      if (token_push) begin
        token_seq[1'(token_count-2'(token_pop))]  <= SEQ_W'(read_seq + SEQ_W'(stored));
        token_bank[1'(token_count-2'(token_pop))] <= upload_bank;
      end
    end
  end

  assign token_count_next = token_count + 2'(token_push) - 2'(token_pop);

  // ==========================================================================
  // Forwarding
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot <= '0;
      read_col  <= '0;
      read_seq  <= '0;
      stored    <= '0;
    end else begin
      if (matrix_pop) read_col <= '0;
      else if (column_pop) read_col <= read_col + 1'b1;
      if (matrix_pop) begin
        read_slot <= next_slot(read_slot);
        read_seq  <= read_seq + 1'b1;
      end
      stored <= stored_next;
    end
  end

  assign stored_next = stored + COUNT_W'(commit) - COUNT_W'(matrix_pop);

  always_comb begin
    chan_o             = '0;
    chan_o.column      = slot_column[read_slot][read_col];
    chan_o.col_idx     = read_col;
    chan_o.subcarrier  = slot_sc[read_slot];
    chan_o.bank        = slot_bank[read_slot];
    chan_o.upload_last = slot_last[read_slot];
    chan_o.params      = slot_params[read_slot];
    if (token_head) begin
      chan_o.column      = '0;
      chan_o.col_idx     = '0;
      chan_o.subcarrier  = '0;
      chan_o.bank        = token_bank[0];
      chan_o.end_only    = 1'b1;
      chan_o.upload_last = 1'b1;
      chan_o.params      = '0;
    end
  end

  assign chan_valid_o = token_head || (stored != '0);

  // ==========================================================================
  // Ready for the next cycle
  // ==========================================================================

  // A slot stays allocated while a started matrix is assembled
  assign matrix_active_next = beat_valid_i ? (begin_matrix || (in_order && !complete))
                                           : matrix_active;
  assign upload_discard_next = new_upload ? !start_ok : upload_discard;

  assign slot_free = (stored_next < COUNT_W'(MATRICES))
      || (matrix_active_next && !upload_discard_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_o <= 1'b1;
    end else begin
      ready_o <= slot_free && (token_count_next < 2'(TOKENS)) && !flip_i
          && (target_state_i != BANK_DRAINING);
    end
  end

  assign empty_o = (stored == '0) && (token_count == '0) && !commit && !token_push;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_chan_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chan_valid_o && !chan_ready_i |=> chan_valid_o && $stable(
      chan_o
  ));
  a_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_i |-> ready_o);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (begin_matrix && store_col && !matrix_active) |-> (stored < COUNT_W'(MATRICES)));
  a_stored_range :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= COUNT_W'(MATRICES));
  a_token_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   token_push |-> (token_count < 2'(TOKENS)) || token_pop);
  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (token_count != '0) |-> (SEQ_W'(token_seq[0] - read_seq) <= SEQ_W'(MATRICES)));
  a_start_not_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid_i |-> (target_state_i != BANK_DRAINING));
  // Nothing of an upload that a flip discards is queued at the flip
  a_flip_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flip_i |-> empty_o);
  a_commit_token_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && token_push));
  a_matrix_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
                   matrix_active |-> (matrix_col != '0) && (matrix_col <= matrix_end)
                   && ((matrix_end == COL_W'(NARROW_LAST)) || (matrix_end == COL_W'(WIDE_LAST))));
  a_read_column :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chan_valid_o && !token_head |-> (read_col <= slot_end[read_slot]));
`endif

endmodule
