// ============================================================================
// sit_reorder.sv : Reorder buffer, timed egress and symbol drop
// ============================================================================

module sit_reorder
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG  = SIT_CFG_DEFAULT,
    parameter type      in_t = sit_llr_beat_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic          [  TIME_W-1:0] cycle_i,
    input  logic                         sym_valid_i,
    input  sit_sym_info_t                sym_i,
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  in_t                          in_i,
    output logic          [  SLOT_W-1:0] slot_ptr_o,
    output logic                         m_axis_tvalid,
    input  logic                         m_axis_tready,
    output logic          [M_DATA_W-1:0] m_axis_tdata,
    output logic          [M_USER_W-1:0] m_axis_tuser,
    output logic                         m_axis_tlast,
    output logic                         margin_valid_o,
    output logic          [  TIME_W-1:0] margin_o,
    output sit_events_t                  events_o
);

  localparam int unsigned DEPTH = CFG.ROB_DEPTH;
  localparam int unsigned SLACK = CFG.ROB_SLACK;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned UPPER_W = SLOT_W - INDEX_W;
  localparam int unsigned LLR_BITS = LLR_COUNT * LLR_W;
  localparam int unsigned WORD_W = LLR_BITS + 2;
  localparam int unsigned RECORDS = 1 << $clog2(SLACK + 2);
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned COUNT_W = RECORD_W + 1;
  localparam int unsigned BUFFERS = 3;
  localparam int unsigned SYMBOLS = 4;
  localparam int unsigned CLOSE_LEAD = 4;
  localparam int unsigned LATE_LIMIT = 6;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [UPPER_W-1:0] upper_t;

  // Word layout in the RAM
  typedef struct packed {
    logic [LLR_BITS-1:0] llr;
    logic                erasure;
    logic                early_stop;
  } word_t;

  // One closed slot waiting to be shown
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SYM_W-1:0]  sym_idx;
    logic [SC_W-1:0]   vec_idx;
    logic [NVEC_W-1:0] left;
    logic              missing;
  } record_t;

  // ==========================================================================
  // Write path
  // ==========================================================================

  logic                in_take;
  logic   [TIME_W-1:0] margin;
  logic                accept;
  logic                write_q;
  logic                late_q;
  logic   [SLOT_W-1:0] write_slot_q;
  word_t               write_word_q;
  logic   [TIME_W-1:0] margin_q;
  logic   [ DEPTH-1:0] valid_q;
  upper_t [ DEPTH-1:0] upper_q;

  // Every beat is taken, and a late one is discarded here
  assign in_ready_o = 1'b1;
  assign in_take    = in_valid_i;
  assign margin     = in_i.tag.t_slot - cycle_i;
  assign accept     = ($signed(margin) >= $signed(TIME_W'(LATE_LIMIT)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      late_q  <= 1'b0;
    end else begin
      write_q <= in_take && accept;
      late_q  <= in_take && !accept;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      write_slot_q            <= in_i.tag.slot;
      write_word_q.llr        <= in_i.llr;
      write_word_q.erasure    <= in_i.erasure;
      write_word_q.early_stop <= in_i.early_stop;
      margin_q                <= margin;
    end
  end

  assign margin_valid_o = write_q;
  assign margin_o       = margin_q;

  // ==========================================================================
  // Symbol queue and slot walk
  // ==========================================================================

  logic                                      symbol_ready;
  logic                                      symbol_valid;
  logic          [$bits(sit_sym_info_t)-1:0] symbol_data;
  logic          [    $clog2(SYMBOLS+1)-1:0] symbol_count;
  // The symbol's descriptor, bank and pool tags are not needed at the output
  // verilator lint_off UNUSEDSIGNAL
  sit_sym_info_t                             symbol;
  // verilator lint_on UNUSEDSIGNAL
  logic                                      walk_load;
  logic                                      walk_valid_q;
  logic          [                SYM_W-1:0] walk_sym_q;
  logic          [               SLOT_W-1:0] walk_slot_q;
  logic          [                 SC_W-1:0] walk_vec_q;
  logic          [               NVEC_W-1:0] walk_left_q;
  logic          [                  C_W-1:0] walk_cadence_q;
  logic                                      walk_dropped_q;
  logic          [               TIME_W-1:0] close_distance_q;
  logic                                      close_q;
  logic                                      close;

  sit_fifo #(
      .WIDTH($bits(sit_sym_info_t)),
      .DEPTH(SYMBOLS)
  ) u_symbols (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sym_valid_i),
      .in_ready (symbol_ready),
      .in_data  (sym_i),
      .out_valid(symbol_valid),
      .out_ready(walk_load),
      .out_data (symbol_data),
      .count    (symbol_count)
  );

  assign symbol    = sit_sym_info_t'(symbol_data);
  assign walk_load = !walk_valid_q && symbol_valid;
  assign close     = close_q;

  // Close flag for the next cycle, suppressed while the close time moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= 1'b0;
    end else begin
      close_q <= walk_valid_q && !close && ($signed(close_distance_q) <= $signed(TIME_W'(1)));
    end
  end

  // Close time of the walk less the cycle count, kept as a register so that
  // the close flag takes no subtract of the count. The count rises by one
  // every cycle from the same reset as the walk.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_distance_q <= '0;
    end else if (walk_load) begin
      close_distance_q <= symbol.t_first - TIME_W'(CLOSE_LEAD) - cycle_i - TIME_W'(1);
    end else if (close && (walk_left_q != '0)) begin
      close_distance_q <= close_distance_q + TIME_W'(walk_cadence_q) - TIME_W'(1);
    end else begin
      close_distance_q <= close_distance_q - TIME_W'(1);
    end
  end

  // Drop inputs, defined with the egress state below
  logic             drop;
  logic [SYM_W-1:0] drop_sym;
  logic             push_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q   <= 1'b0;
      walk_sym_q     <= '0;
      walk_slot_q    <= '0;
      walk_vec_q     <= '0;
      walk_left_q    <= '0;
      walk_cadence_q <= '0;
      walk_dropped_q <= 1'b0;
    end else if (walk_load) begin
      walk_valid_q   <= 1'b1;
      walk_sym_q     <= symbol.sym_idx;
      walk_slot_q    <= symbol.slot_base;
      walk_vec_q     <= '0;
      walk_left_q    <= symbol.n_vec - 1'b1;
      walk_cadence_q <= symbol.cadence_c;
      walk_dropped_q <= 1'b0;
    end else begin
      if (close) begin
        if (walk_left_q == '0) begin
          walk_valid_q <= 1'b0;
        end else begin
          walk_slot_q <= walk_slot_q + 1'b1;
          walk_vec_q  <= walk_vec_q + 1'b1;
          walk_left_q <= walk_left_q - 1'b1;
        end
      end
      if (drop && walk_valid_q && (walk_sym_q == drop_sym)) walk_dropped_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Close: valid bits and records
  // ==========================================================================

  index_t  close_index;
  upper_t  close_upper;
  logic    close_present;
  record_t close_record;

  assign close_index   = walk_slot_q[INDEX_W-1:0];
  assign close_upper   = walk_slot_q[SLOT_W-1:INDEX_W];
  assign close_present = valid_q[close_index] && (upper_q[close_index] == close_upper);
  assign push_record   = close && !walk_dropped_q && !(drop && (walk_sym_q == drop_sym));

  always_comb begin
    close_record.slot    = walk_slot_q;
    close_record.sym_idx = walk_sym_q;
    close_record.vec_idx = walk_vec_q;
    close_record.left    = walk_left_q;
    close_record.missing = !close_present;
  end

  // Valid bits: set by an accepted write, cleared at the close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      upper_q <= '0;
    end else begin
      if (close) valid_q[close_index] <= 1'b0;
      if (write_q) begin
        valid_q[write_slot_q[INDEX_W-1:0]] <= 1'b1;
        upper_q[write_slot_q[INDEX_W-1:0]] <= write_slot_q[SLOT_W-1:INDEX_W];
      end
    end
  end

  // ==========================================================================
  // Slot come: pointer and drop check
  // ==========================================================================

  logic [CLOSE_LEAD-1:0] come_pipe_q;
  logic [    SLOT_W-1:0] come_slot_q;
  logic                  come_record_q;
  logic                  come;
  logic                  come_next;
  logic [    SLOT_W-1:0] slot_ptr_q;

  assign come      = come_pipe_q[CLOSE_LEAD-1];
  assign come_next = come_pipe_q[CLOSE_LEAD-2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      come_pipe_q   <= '0;
      come_slot_q   <= '0;
      come_record_q <= 1'b0;
      slot_ptr_q    <= '0;
    end else begin
      come_pipe_q <= {come_pipe_q[CLOSE_LEAD-2:0], close};
      if (close) begin
        come_slot_q   <= walk_slot_q;
        come_record_q <= push_record;
      end
      if (come) slot_ptr_q <= come_slot_q + 1'b1;
    end
  end

  assign slot_ptr_o = slot_ptr_q;

  // ==========================================================================
  // Record queue
  // ==========================================================================

  record_t [ RECORDS-1:0] records_q;
  logic    [RECORD_W-1:0] head_q;
  logic    [RECORD_W-1:0] tail_q;
  logic    [ COUNT_W-1:0] count_q;
  record_t                head_record;
  logic    [ COUNT_W-1:0] waiting;
  logic    [ COUNT_W-1:0] drop_count;
  logic                   undue_q;
  logic                   showable;
  logic                   load;

  assign head_record = records_q[head_q];
  assign waiting     = count_q - COUNT_W'(come_record_q && (count_q != '0));
  assign drop        = come && (waiting >= COUNT_W'(SLACK));
  assign drop_sym    = head_record.sym_idx;

  // Records of the head's symbol run from the head to its last vector
  always_comb begin
    if (head_record.left >= NVEC_W'(count_q - 1'b1)) begin
      drop_count = count_q;
    end else begin
      drop_count = COUNT_W'(head_record.left) + 1'b1;
    end
  end

  // The newest record is not due until the cycle before its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undue_q <= 1'b0;
    end else if (push_record) begin
      undue_q <= 1'b1;
    end else if (come_next) begin
      undue_q <= 1'b0;
    end
  end

  assign showable = (count_q != '0) && !(undue_q && (count_q == COUNT_W'(1)) && !come_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_record) tail_q <= tail_q + 1'b1;
      if (drop) begin
        head_q  <= head_q + RECORD_W'(drop_count);
        count_q <= count_q - drop_count + COUNT_W'(push_record);
      end else begin
        if (load) head_q <= head_q + 1'b1;
        count_q <= count_q - COUNT_W'(load) + COUNT_W'(push_record);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_record) records_q[tail_q] <= close_record;
  end

  // ==========================================================================
  // Read-ahead into the beat buffer
  // ==========================================================================

  logic  [RECORD_W-1:0] fetch_q;
  logic                 fetch;
  logic                 in_flight_q;
  logic  [         1:0] buffer_count_q;
  word_t [ BUFFERS-1:0] buffer_q;
  logic  [  WORD_W-1:0] read_data;
  logic                 buffer_push;
  logic  [         1:0] buffer_slot;

  assign fetch = !drop && (fetch_q != tail_q) &&
      ((3'(buffer_count_q) + 3'(in_flight_q)) < 3'(BUFFERS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q     <= '0;
      in_flight_q <= 1'b0;
    end else if (drop) begin
      fetch_q     <= head_q + RECORD_W'(drop_count);
      in_flight_q <= 1'b0;
    end else begin
      if (fetch) fetch_q <= fetch_q + 1'b1;
      in_flight_q <= fetch;
    end
  end

  sit_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(records_q[fetch_q].slot[INDEX_W-1:0]),
      .rd_data(read_data),
      .wr_en  (write_q),
      .wr_addr(write_slot_q[INDEX_W-1:0]),
      .wr_data(write_word_q)
  );

  assign buffer_push = in_flight_q && !drop;
  assign buffer_slot = buffer_count_q - 2'(load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
    end else if (drop) begin
      buffer_count_q <= '0;
    end else begin
      buffer_count_q <= buffer_count_q - 2'(load) + 2'(buffer_push);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int unsigned i = 0; i + 1 < BUFFERS; i++) buffer_q[i] <= buffer_q[i+1];
    end
    if (buffer_push) buffer_q[buffer_slot] <= word_t'(read_data);
  end

  // ==========================================================================
  // Output port
  // ==========================================================================

  logic                            port_free;
  logic                            transfer;
  logic                            out_valid_q;
  logic             [LLR_BITS-1:0] out_data_q;
  sit_m_user_body_t                out_user_q;
  logic                            out_last_q;
  logic             [  SLOT_W-1:0] out_slot_q;
  logic                            prev_dropped_q;

  assign transfer  = out_valid_q && m_axis_tready;
  assign port_free = !out_valid_q || m_axis_tready;
  assign load      = port_free && showable && (buffer_count_q != '0) && !drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      prev_dropped_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
      end else if (transfer) begin
        out_valid_q <= 1'b0;
      end
      if (drop) begin
        prev_dropped_q <= 1'b1;
      end else if (load) begin
        prev_dropped_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data_q              <= head_record.missing ? '0 : buffer_q[0].llr;
      out_user_q.sym_idx      <= head_record.sym_idx;
      out_user_q.vec_idx      <= head_record.vec_idx;
      out_user_q.erasure      <= head_record.missing || buffer_q[0].erasure;
      out_user_q.missing      <= head_record.missing;
      out_user_q.early_stop   <= !head_record.missing && buffer_q[0].early_stop;
      out_user_q.prev_dropped <= prev_dropped_q;
      out_last_q              <= (head_record.left == '0);
      out_slot_q              <= head_record.slot;
    end
  end

  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata  = out_data_q;
  assign m_axis_tuser  = M_USER_W'(out_user_q);
  assign m_axis_tlast  = out_last_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  logic shown_q;
  logic missing_q;
  logic drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q   <= 1'b0;
      missing_q <= 1'b0;
      drop_q    <= 1'b0;
    end else begin
      shown_q   <= load;
      missing_q <= load && head_record.missing;
      drop_q    <= drop;
    end
  end

  always_comb begin
    events_o             = '0;
    events_o.late_result = late_q;
    events_o.missing     = missing_q;
    events_o.drop        = drop_q;
    events_o.vector_out  = shown_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Entries are taken from the low slot bits
  if ((1 << INDEX_W) != DEPTH) begin : g_depth_check
    $error("ROB_DEPTH must be a power of two");
  end

  logic              delivered_q;
  logic [SLOT_W-1:0] delivered_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q      <= 1'b0;
      delivered_slot_q <= '0;
    end else if (transfer) begin
      delivered_q      <= 1'b1;
      delivered_slot_q <= out_slot_q;
    end
  end

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
                   $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) transfer && delivered_q |-> $signed(
      out_slot_q - delivered_slot_q
  ) > 0);

  a_write_before_slot :
  assert property (@(posedge clk) disable iff (!rst_n) write_q |-> $signed(
      write_slot_q - slot_ptr_q
  ) >= 0);

  a_write_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_q |-> !valid_q[write_slot_q[INDEX_W-1:0]]);

  a_write_not_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_q && close |-> write_slot_q[INDEX_W-1:0] != close_index);

  a_symbol_room :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid_i |-> symbol_ready);

  a_records_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(SLACK + 1));

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   3'(buffer_count_q) + 3'(in_flight_q) <= 3'(BUFFERS));

  a_buffer_records :
  assert property (@(posedge clk) disable iff (!rst_n)
                   COUNT_W'(buffer_count_q) + COUNT_W'(in_flight_q) <= count_q);

  a_no_show_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !load ##1 !load ##1 !load);

  a_symbol_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) walk_load |-> symbol_count != '0);

  a_symbol_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_load |-> symbol.n_vec != '0);
`endif

endmodule
