// ============================================================================
// sit_fv_reorder_sva.sv : Reorder buffer order, content and timing assertions
// ============================================================================

module sit_fv_reorder_sva
  import sit_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [         TIME_W-1:0] cycle_i,
    input logic                       sym_valid_i,
    // Only the low symbol bits select an entry of the symbol table
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [          SYM_W-1:0] sym_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [         SLOT_W-1:0] sym_slot_base,
    input logic [         NVEC_W-1:0] sym_n_vec,
    input logic [         TIME_W-1:0] sym_t_first,
    input logic [            C_W-1:0] sym_cadence,
    input logic                       in_valid_i,
    input logic [         SLOT_W-1:0] in_slot,
    input logic [         TIME_W-1:0] in_t_slot,
    input logic [LLR_COUNT*LLR_W-1:0] in_llr,
    input logic                       in_erasure,
    input logic                       in_early_stop,
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic [       M_DATA_W-1:0] m_axis_tdata,
    input logic [       M_USER_W-1:0] m_axis_tuser,
    input logic                       m_axis_tlast,
    input logic                       drop_event
);

  localparam int unsigned LATE_LIMIT = 6;
  localparam int unsigned SYMBOLS = 8;
  localparam int unsigned SYMBOL_W = $clog2(SYMBOLS);
  localparam int unsigned ENTRIES = 4096;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef struct packed {
    logic [SLOT_W-1:0] base;
    logic [NVEC_W-1:0] n_vec;
    logic [TIME_W-1:0] t_first;
    logic [C_W-1:0]    cadence;
  } symbol_t;

  symbol_t                        symbols_q      [SYMBOLS];
  // Accepted writes by slot, kept with the whole slot number so that the
  // entries of dropped symbols never match a later slot
  logic             [ENTRIES-1:0] written_q;
  logic             [ SLOT_W-1:0] slot_q         [ENTRIES];
  logic             [       31:0] digest_q       [ENTRIES];
  logic                           erasure_q      [ENTRIES];
  logic                           early_q        [ENTRIES];
  logic             [ENTRY_W-1:0] in_entry;
  logic             [ENTRY_W-1:0] shown_entry;
  logic                           shown_written;
  sit_m_user_body_t               user;
  symbol_t                        shown_symbol;
  logic             [ SLOT_W-1:0] shown_slot;
  logic             [ TIME_W-1:0] shown_t_slot;
  logic                           held_q;
  logic                           shown;
  logic                           any_shown_q;
  logic             [  SYM_W-1:0] prev_sym_q;
  logic             [   SC_W-1:0] prev_vec_q;
  logic                           prev_last_q;
  logic                           ready_always_q;
  logic                           accept;
  logic             [        2:0] drops_q;
  logic             [  SYM_W-1:0] skipped;

  function automatic logic [31:0] digest(input logic [LLR_COUNT*LLR_W-1:0] llr);
    logic [31:0] value;
    value = '0;
    for (int word = 0; word < LLR_COUNT * LLR_W / 32; word++) value ^= llr[32*word+:32];
    return value;
  endfunction

  assign user = sit_m_user_body_t'(m_axis_tuser[$bits(sit_m_user_body_t)-1:0]);
  assign shown = m_axis_tvalid && !held_q;
  assign shown_symbol = symbols_q[user.sym_idx[SYMBOL_W-1:0]];
  assign shown_slot = shown_symbol.base + SLOT_W'(user.vec_idx);
  assign shown_t_slot = shown_symbol.t_first + TIME_W'(user.vec_idx) * TIME_W'(shown_symbol.cadence);
  assign accept = in_valid_i && ($signed(in_t_slot - cycle_i) >= $signed(TIME_W'(LATE_LIMIT)));
  assign in_entry = in_slot[ENTRY_W-1:0];
  assign shown_entry = shown_slot[ENTRY_W-1:0];
  assign shown_written = written_q[shown_entry] && (slot_q[shown_entry] == shown_slot);
  assign skipped = any_shown_q ? (user.sym_idx - prev_sym_q - SYM_W'(prev_last_q)) : user.sym_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (shown) written_q[shown_entry] <= 1'b0;
      if (accept) written_q[in_entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_q[in_entry]    <= in_slot;
      digest_q[in_entry]  <= digest(in_llr);
      erasure_q[in_entry] <= in_erasure;
      early_q[in_entry]   <= in_early_stop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= 1'b0;
      any_shown_q    <= 1'b0;
      ready_always_q <= 1'b1;
      drops_q        <= '0;
    end else begin
      if (sym_valid_i) begin
        symbols_q[sym_idx[SYMBOL_W-1:0]] <= '{
            base: sym_slot_base,
            n_vec: sym_n_vec,
            t_first: sym_t_first,
            cadence: sym_cadence
        };
      end
      held_q <= m_axis_tvalid && !m_axis_tready;
      if (!m_axis_tready) ready_always_q <= 1'b0;
      if (shown) drops_q <= '0;
      else if (drop_event && (drops_q != '1)) drops_q <= drops_q + 1'b1;
      if (shown) begin
        any_shown_q <= 1'b1;
        prev_sym_q  <= user.sym_idx;
        prev_vec_q  <= user.vec_idx;
        prev_last_q <= m_axis_tlast;
      end
    end
  end

  a_rob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
                   $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));
  a_rob_drop_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shown && user.prev_dropped |-> user.vec_idx == '0 &&
                   (!any_shown_q || $signed(
      user.sym_idx - prev_sym_q
  ) > 0));
  a_rob_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) shown |-> skipped == SYM_W'(drops_q));
  a_rob_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shown && !user.prev_dropped && !any_shown_q |->
                   user.sym_idx == '0 && user.vec_idx == '0);
  a_rob_next_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shown && !user.prev_dropped && any_shown_q && prev_last_q |->
                   user.sym_idx == prev_sym_q + 1'b1 && user.vec_idx == '0);
  a_rob_next_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shown && !user.prev_dropped && any_shown_q && !prev_last_q |->
                   user.sym_idx == prev_sym_q && user.vec_idx == prev_vec_q + 1'b1);
  a_rob_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shown |-> m_axis_tlast == (NVEC_W'(user.vec_idx) == shown_symbol.n_vec - 1'b1));
  a_rob_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shown && shown_written |-> !user.missing &&
                   digest(
      m_axis_tdata
  ) == digest_q[shown_entry] && user.erasure == erasure_q[shown_entry] &&
      user.early_stop == early_q[shown_entry]);
  a_rob_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shown && !shown_written |-> user.missing && user.erasure &&
                   m_axis_tdata == '0);
  a_rob_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shown && ready_always_q && m_axis_tready |-> cycle_i == shown_t_slot);

endmodule
