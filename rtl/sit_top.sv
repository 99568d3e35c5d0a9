// ============================================================================
// sit_top.sv : Situla-SD soft-output MIMO sphere detector
// ============================================================================

module sit_top
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG = SIT_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Channel and data input
    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    input  logic [S_DATA_W-1:0] s_axis_tdata,
    input  logic [S_USER_W-1:0] s_axis_tuser,

    // LLR output
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [M_DATA_W-1:0] m_axis_tdata,
    output logic [M_USER_W-1:0] m_axis_tuser,
    output logic                m_axis_tlast,

    // Configuration and status
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq
);

  localparam int unsigned ENGINES = CFG.NUM_ENGINES;
  localparam int unsigned CONTEXTS = CFG.NUM_CONTEXTS;
  localparam int unsigned LANES = CFG.NUM_LANES;
  localparam int unsigned PORTS = ENGINES + LANES + 1;
  localparam int unsigned ERASURE_PORT = ENGINES + LANES;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_sync_n;

  sit_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // ==========================================================================
  // Shared signals
  // ==========================================================================

  logic            [           TIME_W-1:0]               cycle;

  sit_desc_full_t  [                  1:0]               applied_desc;
  sit_pending_t                                          pending;

  sit_commit_t                                           commit;
  sit_qrd_params_t                                       qrd_params;
  logic                                                  apply;
  logic                                                  apply_slot;
  logic            [            SYM_W-1:0]               cur_sym;

  sit_sym_info_t                                         sym_info;
  logic                                                  sym_valid;

  sit_events_t                                           events_ingress;
  sit_events_t                                           events_chmem;
  sit_events_t                                           events_sched;
  sit_events_t                                           events_llr;
  sit_events_t                                           events_reorder;
  sit_events_t                                           events_all;

  logic                                                  margin_valid;
  logic            [           TIME_W-1:0]               margin;
  logic                                                  cnt_clear;
  logic            [     NUM_COUNTERS-1:0][        31:0] counters;

  // Channel path
  logic                                                  chan_valid;
  logic                                                  chan_ready;
  sit_chan_req_t                                         chan_req;
  logic                                                  qrd_valid;
  logic                                                  qrd_ready;
  sit_qrd_rsp_t                                          qrd_rsp;
  logic                                                  qrd_busy;

  logic                                                  upload_start;
  sit_shape_t                                            upload_shape;
  sit_shape_t                                            active_shape;
  logic                                                  target_bank;
  sit_bank_e                                             target_state;
  logic                                                  flip;
  logic                                                  active_bank;
  logic                                                  active_complete;
  logic                                                  chan_wr_busy;
  sit_bank_e       [                  1:0]               bank_state;
  logic                                                  vec_inc_valid;
  logic                                                  vec_inc_bank;
  logic                                                  vec_dec_valid;
  logic                                                  vec_dec_bank;

  // Data path
  logic                                                  vec_valid;
  logic                                                  vec_ready;
  sit_vec_req_t                                          vec_req;

  logic                                                  qh_rd_en;
  logic                                                  qh_rd_bank;
  logic            [             SC_W-1:0]               qh_rd_sc;
  logic            [       ROW_PAIR_W-1:0]               qh_rd_row;
  logic            [       2*S_DATA_W-1:0]               qh_rd_data;
  logic                                                  qh_rd_sc_valid;

  logic                                                  rvec_valid;
  logic                                                  rvec_ready;
  sit_rvec_t                                             rvec;

  logic                                                  rrec_rd_en;
  logic                                                  rrec_rd_bank;
  logic            [             SC_W-1:0]               rrec_rd_sc;
  sit_rrec_t                                             rrec_rd_data;
  logic                                                  rrec_rd_sc_valid;

  logic            [           SLOT_W-1:0]               slot_ptr;

  // Engines
  logic                                                  load_valid;
  logic            [$clog2(ENGINES+1)-1:0]               load_engine;
  logic            [                  1:0]               load_ctx;
  sit_ctx_load_t                                         load;
  logic            [          ENGINES-1:0][ LEVEL_W-1:0] load_levels;
  logic            [          ENGINES-1:0][  SLOT_W-1:0] load_slot;
  sit_stop_t       [          ENGINES-1:0][CONTEXTS-1:0] stop;
  logic            [          ENGINES-1:0][CONTEXTS-1:0] ctx_free;
  logic            [          ENGINES-1:0]               pass_valid;
  logic            [          ENGINES-1:0][         1:0] pass_ctx;
  logic            [          ENGINES-1:0][CONTEXTS-1:0] first_leaf;
  logic            [          ENGINES-1:0]               yield_valid;
  logic            [          ENGINES-1:0][         1:0] yield_ctx;

  // K-best lanes
  logic                                                  kb_load_valid;
  logic            [        KB_LANE_W-1:0]               kb_load_lane;
  logic            [            LANES-1:0]               kb_lane_free;

  logic            [            PORTS-1:0]               res_valid;
  logic            [            PORTS-1:0]               res_ready;
  sit_result_t     [            PORTS-1:0]               res;
  logic                                                  ers_next_valid;
  logic            [           SLOT_W-1:0]               ers_next_slot;

  logic                                                  llr_valid;
  logic                                                  llr_ready;
  sit_llr_beat_t                                         llr_beat;

  // ==========================================================================
  // Configuration and status
  // ==========================================================================

  sit_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .applied_desc_o(applied_desc),
      .pending_o     (pending),
      .commit_o      (commit),
      .qrd_params_o  (qrd_params),
      .apply_i       (apply),
      .apply_slot_i  (apply_slot),
      .cur_sym_i     (cur_sym),
      .bank_state_i  (bank_state),
      .active_bank_i (active_bank),
      .events_i      (events_all),
      .counters_i    (counters),
      .cnt_clear_o   (cnt_clear)
  );

  // ==========================================================================
  // Input
  // ==========================================================================

  sit_ingress #(
      .CFG   (CFG),
      .chan_t(sit_chan_req_t),
      .vec_t (sit_vec_req_t)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .cycle_o          (cycle),
      .cur_sym_o        (cur_sym),
      .pending_i        (pending),
      .commit_i         (commit),
      .qrd_params_i     (qrd_params),
      .apply_o          (apply),
      .apply_slot_o     (apply_slot),
      .upload_start_o   (upload_start),
      .upload_shape_o   (upload_shape),
      .active_shape_i   (active_shape),
      .target_bank_i    (target_bank),
      .target_state_i   (target_state),
      .flip_o           (flip),
      .active_bank_i    (active_bank),
      .active_complete_i(active_complete),
      .chan_wr_busy_i   (chan_wr_busy),
      .qrd_busy_i       (qrd_busy),
      .vec_inc_valid_o  (vec_inc_valid),
      .vec_inc_bank_o   (vec_inc_bank),
      .chan_valid_o     (chan_valid),
      .chan_ready_i     (chan_ready),
      .chan_o           (chan_req),
      .vec_valid_o      (vec_valid),
      .vec_ready_i      (vec_ready),
      .vec_o            (vec_req),
      .sym_valid_o      (sym_valid),
      .sym_o            (sym_info),
      .events_o         (events_ingress)
  );

  // ==========================================================================
  // Channel path
  // ==========================================================================

  sit_qrd #(
      .req_t(sit_chan_req_t),
      .rsp_t(sit_qrd_rsp_t)
  ) u_qrd (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .req_valid_i(chan_valid),
      .req_ready_o(chan_ready),
      .req_i      (chan_req),
      .rsp_valid_o(qrd_valid),
      .rsp_ready_i(qrd_ready),
      .rsp_o      (qrd_rsp),
      .busy_o     (qrd_busy)
  );

  sit_chmem #(
      .CFG (CFG),
      .wr_t(sit_qrd_rsp_t)
  ) u_chmem (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .wr_valid_i        (qrd_valid),
      .wr_ready_o        (qrd_ready),
      .wr_i              (qrd_rsp),
      .qh_rd_en_i        (qh_rd_en),
      .qh_rd_bank_i      (qh_rd_bank),
      .qh_rd_sc_i        (qh_rd_sc),
      .qh_rd_row_i       (qh_rd_row),
      .qh_rd_data_o      (qh_rd_data),
      .qh_rd_sc_valid_o  (qh_rd_sc_valid),
      .rrec_rd_en_i      (rrec_rd_en),
      .rrec_rd_bank_i    (rrec_rd_bank),
      .rrec_rd_sc_i      (rrec_rd_sc),
      .rrec_rd_data_o    (rrec_rd_data),
      .rrec_rd_sc_valid_o(rrec_rd_sc_valid),
      .upload_start_i    (upload_start),
      .upload_shape_i    (upload_shape),
      .active_shape_o    (active_shape),
      .target_bank_o     (target_bank),
      .target_state_o    (target_state),
      .flip_i            (flip),
      .active_bank_o     (active_bank),
      .active_complete_o (active_complete),
      .wr_busy_o         (chan_wr_busy),
      .bank_state_o      (bank_state),
      .vec_inc_valid_i   (vec_inc_valid),
      .vec_inc_bank_i    (vec_inc_bank),
      .vec_dec_valid_i   (vec_dec_valid),
      .vec_dec_bank_i    (vec_dec_bank),
      .events_o          (events_chmem)
  );

  // ==========================================================================
  // Detection path
  // ==========================================================================

  sit_rot #(
      .req_t(sit_vec_req_t),
      .rsp_t(sit_rvec_t)
  ) u_rot (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .req_valid_i     (vec_valid),
      .req_ready_o     (vec_ready),
      .req_i           (vec_req),
      .qh_rd_en_o      (qh_rd_en),
      .qh_rd_bank_o    (qh_rd_bank),
      .qh_rd_sc_o      (qh_rd_sc),
      .qh_rd_row_o     (qh_rd_row),
      .qh_rd_data_i    (qh_rd_data),
      .qh_rd_sc_valid_i(qh_rd_sc_valid),
      .rsp_valid_o     (rvec_valid),
      .rsp_ready_i     (rvec_ready),
      .rsp_o           (rvec)
  );

  sit_sched #(
      .CFG   (CFG),
      .vec_t (sit_rvec_t),
      .load_t(sit_ctx_load_t),
      .res_t (sit_result_t)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cycle_i           (cycle),
      .applied_desc_i    (applied_desc),
      .sym_valid_i       (sym_valid),
      .sym_i             (sym_info),
      .vec_valid_i       (rvec_valid),
      .vec_ready_o       (rvec_ready),
      .vec_i             (rvec),
      .rrec_rd_en_o      (rrec_rd_en),
      .rrec_rd_bank_o    (rrec_rd_bank),
      .rrec_rd_sc_o      (rrec_rd_sc),
      .rrec_rd_data_i    (rrec_rd_data),
      .rrec_rd_sc_valid_i(rrec_rd_sc_valid),
      .vec_dec_valid_o   (vec_dec_valid),
      .vec_dec_bank_o    (vec_dec_bank),
      .slot_ptr_i        (slot_ptr),
      .load_valid_o      (load_valid),
      .load_engine_o     (load_engine),
      .load_ctx_o        (load_ctx),
      .load_o            (load),
      .load_levels_o     (load_levels),
      .load_slot_o       (load_slot),
      .kb_load_valid_o   (kb_load_valid),
      .kb_load_lane_o    (kb_load_lane),
      .kb_lane_free_i    (kb_lane_free),
      .stop_o            (stop),
      .ctx_free_i        (ctx_free),
      .pass_valid_i      (pass_valid),
      .pass_ctx_i        (pass_ctx),
      .first_leaf_i      (first_leaf),
      .yield_valid_i     (yield_valid),
      .yield_ctx_i       (yield_ctx),
      .ers_valid_o       (res_valid[ERASURE_PORT]),
      .ers_ready_i       (res_ready[ERASURE_PORT]),
      .ers_o             (res[ERASURE_PORT]),
      .ers_next_valid_o  (ers_next_valid),
      .ers_next_slot_o   (ers_next_slot),
      .events_o          (events_sched)
  );

  // Label tables for the soft search
  sit_labels_t [1:0] labels;

  for (genvar slot = 0; slot < 2; slot++) begin : g_labels
    assign labels[slot] = '{
            label_i: applied_desc[slot].desc.label_i,
            label_q: applied_desc[slot].desc.label_q
        };
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    sit_ctx_load_t engine_load;

    // Level count and slot from the engine's own copy
    always_comb begin
      engine_load          = load;
      engine_load.n_levels = load_levels[engine];
      engine_load.tag.slot = load_slot[engine];
    end

    sit_tse #(
        .CFG   (CFG),
        .load_t(sit_ctx_load_t),
        .res_t (sit_result_t)
    ) u_tse (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .cycle_i      (cycle),
        .load_valid_i (load_valid && (load_engine == engine)),
        .load_ctx_i   (load_ctx),
        .load_i       (engine_load),
        .labels_i     (labels),
        .stop_i       (stop[engine]),
        .ctx_free_o   (ctx_free[engine]),
        .pass_valid_o (pass_valid[engine]),
        .pass_ctx_o   (pass_ctx[engine]),
        .first_leaf_o (first_leaf[engine]),
        .yield_valid_o(yield_valid[engine]),
        .yield_ctx_o  (yield_ctx[engine]),
        .res_valid_o  (res_valid[engine]),
        .res_ready_i  (res_ready[engine]),
        .res_o        (res[engine])
    );
  end

  sit_kbest #(
      .CFG   (CFG),
      .load_t(sit_ctx_load_t),
      .res_t (sit_result_t)
  ) u_kbest (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .cycle_i     (cycle),
      .load_valid_i(kb_load_valid),
      .load_lane_i (kb_load_lane),
      .load_i      (load),
      .labels_i    (labels),
      .lane_free_o (kb_lane_free),
      .res_valid_o (res_valid[ENGINES+:LANES]),
      .res_ready_i (res_ready[ENGINES+:LANES]),
      .res_o       (res[ENGINES+:LANES])
  );

  // ==========================================================================
  // Output path
  // ==========================================================================

  sit_llr #(
      .CFG  (CFG),
      .res_t(sit_result_t),
      .out_t(sit_llr_beat_t)
  ) u_llr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .applied_desc_i(applied_desc),
      .res_valid_i   (res_valid),
      .res_ready_o   (res_ready),
      .res_i         (res),
      .next_valid_i  (ers_next_valid),
      .next_slot_i   (ers_next_slot),
      .out_valid_o   (llr_valid),
      .out_ready_i   (llr_ready),
      .out_o         (llr_beat),
      .events_o      (events_llr)
  );

  sit_reorder #(
      .CFG (CFG),
      .in_t(sit_llr_beat_t)
  ) u_reorder (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cycle_i       (cycle),
      .sym_valid_i   (sym_valid),
      .sym_i         (sym_info),
      .in_valid_i    (llr_valid),
      .in_ready_o    (llr_ready),
      .in_i          (llr_beat),
      .slot_ptr_o    (slot_ptr),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .margin_valid_o(margin_valid),
      .margin_o      (margin),
      .events_o      (events_reorder)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  assign events_all = events_ingress | events_chmem | events_sched | events_llr | events_reorder;

  sit_mon u_mon (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .events_i      (events_all),
      .margin_valid_i(margin_valid),
      .margin_i      (margin),
      .clear_i       (cnt_clear),
      .counters_o    (counters)
  );

endmodule
