// ============================================================================
// sit_fv_bind.sv : Formal property checkers bound into the units
// ============================================================================

bind sit_sched sit_fv_sched_sva #(
    .ENGINES    (CFG.NUM_ENGINES),
    .CONTEXTS   (CFG.NUM_CONTEXTS),
    .QUEUE_DEPTH(CFG.QUEUE_DEPTH),
    .LANES      (CFG.NUM_LANES)
) u_fv_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cycle_i        (cycle_i),
    .vec_valid_i    (vec_valid_i),
    .vec_ready_o    (vec_ready_o),
    .vec_tag        (vec_i.tag),
    .load_valid_o   (load_valid_o),
    .load_engine_o  (load_engine_o),
    .load_ctx_o     (load_ctx_o),
    .load_tag       (load_o.tag),
    .load_levels    (load_o.n_levels),
    .ers_valid_o    (ers_valid_o),
    .ers_ready_i    (ers_ready_i),
    .ers_tag        (ers_o.head.tag),
    .ers_beat       (ers_o.beat),
    .vec_dec_valid_o(vec_dec_valid_o),
    .ctx_free_i     (ctx_free_i),
    .stop_o         (stop_o),
    .head_valid     (head_valid),
    .gate_open      (gate_open),
    .head_chan_bad  (head.chan_bad),
    .late           (late),
    .queue_waiting  (queue_count != '0),
    .pool_active    (pool_active),
    .remainder      (remainder),
    .reserve        (reserve),
    .kb_load_valid_o(kb_load_valid_o),
    .head_kbest     (head.kbest),
    .kb_due         (kb_due),
    .kb_lane_free_i (kb_lane_free_i),
    .kb_load_lane_o (kb_load_lane_o)
);

bind sit_kbest_lane sit_fv_kbest_sva u_fv_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cycle_i     (cycle_i),
    .load_valid_i(load_valid_i),
    .load_tag    (load_i.tag),
    .res_valid_o (res_valid_o),
    .res_ready_i (res_ready_i),
    .res_beat    (res_o.beat),
    .res_tag     (res_o.head.tag)
);

bind sit_reorder sit_fv_reorder_sva u_fv_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cycle_i      (cycle_i),
    .sym_valid_i  (sym_valid_i),
    .sym_idx      (sym_i.sym_idx),
    .sym_slot_base(sym_i.slot_base),
    .sym_n_vec    (sym_i.n_vec),
    .sym_t_first  (sym_i.t_first),
    .sym_cadence  (sym_i.cadence_c),
    .in_valid_i   (in_valid_i),
    .in_slot      (in_i.tag.slot),
    .in_t_slot    (in_i.tag.t_slot),
    .in_llr       (in_i.llr),
    .in_erasure   (in_i.erasure),
    .in_early_stop(in_i.early_stop),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .drop_event   (events_o.drop)
);

bind sit_tse sit_fv_tse_sva #(
    .CONTEXTS(CFG.NUM_CONTEXTS)
) u_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .load_valid_i(load_valid_i),
    .load_ctx_i(load_ctx_i),
    .load_tag(load_i.tag),
    .stop_i(stop_i),
    .ctx_free_o(ctx_free_o),
    .pass_valid_o(pass_valid_o),
    .pass_ctx_o(pass_ctx_o),
    .res_valid_o(res_valid_o),
    .res_tag(res_o.head.tag),
    .levels_q(levels_q),
    .buffer_valid_q(buffer_valid_q),
    .forward_level({
      forward_q[3].level, forward_q[2].level, forward_q[1].level, forward_q[0].level
    }),
    .busy_q(busy_q),
    .ended_q(ended_q),
    .forward_valid_q(forward_valid_q),
    .select_level(select_level),
    .from_buffer(from_buffer),
    .lock_q(lock_q),
    .choice(choice),
    .exp_valid(exp_valid),
    .exp_ctx(exp_ctx),
    .exp_level(exp_level),
    .leaf_q(leaf_q),
    .soft_q(soft_q),
    .bound_q(bound_q),
    .res_no_leaf(res_o.head.no_leaf),
    .slot_ctx(slot_ctx),
    .deadline_q(deadline_q)
);
