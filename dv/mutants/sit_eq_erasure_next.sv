// ============================================================================
// sit_eq_erasure_next.sv : Dispatch and LLR units joined at the erasure port
// ============================================================================

module sit_eq_erasure_next
  import sit_pkg::*;
#(
    parameter int unsigned ENGINES = 2,
    parameter int unsigned CONTEXTS = 4,
    parameter int unsigned QUEUE_DEPTH = 64,
    parameter sit_cfg_t CFG = '{
        NUM_ENGINES: ENGINES,
        NUM_CONTEXTS: CONTEXTS,
        MAX_STREAMS: 8,
        MAX_ANTENNAS: 8,
        NUM_SUBCARRIERS: 64,
        QUEUE_DEPTH: QUEUE_DEPTH,
        ROB_DEPTH: 64,
        ROB_SLACK: 16,
        CHAN_FIFO_MATRICES: 2,
        DATA_FIFO_VECTORS: 8
    }
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic           [                   TIME_W-1:0]                       cycle_i,
    input  sit_desc_full_t [                          1:0]                       applied_desc_i,
    input  logic                                                                 sym_valid_i,
    input  sit_sym_info_t                                                        sym_i,
    input  logic                                                                 vec_valid_i,
    output logic                                                                 vec_ready_o,
    input  sit_rvec_t                                                            vec_i,
    output logic                                                                 rrec_rd_en_o,
    output logic                                                                 rrec_rd_bank_o,
    output logic           [                     SC_W-1:0]                       rrec_rd_sc_o,
    input  sit_rrec_t                                                            rrec_rd_data_i,
    input  logic                                                                 rrec_rd_sc_valid_i,
    output logic                                                                 vec_dec_valid_o,
    output logic                                                                 vec_dec_bank_o,
    input  logic           [                   SLOT_W-1:0]                       slot_ptr_i,
    output logic                                                                 load_valid_o,
    output logic           [$clog2(CFG.NUM_ENGINES+1)-1:0]                       load_engine_o,
    output logic           [                          1:0]                       load_ctx_o,
    output sit_tag_t                                                             load_tag_o,
    output logic           [                  LEVEL_W-1:0]                       load_levels_o,
    output sit_stop_t      [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] stop_o,
    input  logic           [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] busy_next_i,
    input  logic           [          CFG.NUM_ENGINES-1:0]                       pass_valid_i,
    input  logic           [          CFG.NUM_ENGINES-1:0][                 1:0] pass_ctx_i,
    input  logic           [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] first_leaf_i,
    input  logic           [          CFG.NUM_ENGINES-1:0]                       yield_valid_i,
    input  logic           [          CFG.NUM_ENGINES-1:0][                 1:0] yield_ctx_i,
    input  logic           [          CFG.NUM_ENGINES-1:0]                       engine_valid_i,
    output logic           [          CFG.NUM_ENGINES-1:0]                       engine_ready_o,
    input  sit_result_t    [          CFG.NUM_ENGINES-1:0]                       engine_res_i,
    output logic                                                                 erasure_taken_o,
    output sit_result_t                                                          erasure_res_o,
    output logic                                                                 out_valid_o,
    input  logic                                                                 out_ready_i,
    output sit_tag_t                                                             out_tag_o,
    output logic                                                                 out_erasure_o,
    output logic                                                                 out_early_stop_o,
    output sit_events_t                                                          sched_events_o,
    output sit_events_t                                                          llr_events_o
);

  localparam int unsigned PORTS = CFG.NUM_ENGINES + 1;

  // Engine busy flags
  logic [CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_next_i;
    end
  end

  // Result ports, the erasure port last as in the top
  logic          [PORTS-1:0] port_valid;
  logic          [PORTS-1:0] port_ready;
  sit_result_t   [PORTS-1:0] port_res;
  logic                      port_next_valid;
  logic          [SLOT_W-1:0] port_next_slot;
  sit_ctx_load_t             load;
  sit_llr_beat_t             out_beat;

  assign port_valid[CFG.NUM_ENGINES-1:0] = engine_valid_i;
  assign port_res[CFG.NUM_ENGINES-1:0]   = engine_res_i;
  assign engine_ready_o                  = port_ready[CFG.NUM_ENGINES-1:0];

  // The valid flag of the erasure port stays inside the wrapper, so that
  // the proof keeps it in the partition of the next-erasure flag
  assign erasure_taken_o = port_valid[CFG.NUM_ENGINES] && port_ready[CFG.NUM_ENGINES];
  assign erasure_res_o   = port_res[CFG.NUM_ENGINES];

  assign load_tag_o    = load.tag;
  assign load_levels_o = load.n_levels;

  sit_sched #(
      .CFG   (CFG),
      .vec_t (sit_rvec_t),
      .load_t(sit_ctx_load_t),
      .res_t (sit_result_t)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .cycle_i           (cycle_i),
      .applied_desc_i    (applied_desc_i),
      .sym_valid_i       (sym_valid_i),
      .sym_i             (sym_i),
      .vec_valid_i       (vec_valid_i),
      .vec_ready_o       (vec_ready_o),
      .vec_i             (vec_i),
      .rrec_rd_en_o      (rrec_rd_en_o),
      .rrec_rd_bank_o    (rrec_rd_bank_o),
      .rrec_rd_sc_o      (rrec_rd_sc_o),
      .rrec_rd_data_i    (rrec_rd_data_i),
      .rrec_rd_sc_valid_i(rrec_rd_sc_valid_i),
      .vec_dec_valid_o   (vec_dec_valid_o),
      .vec_dec_bank_o    (vec_dec_bank_o),
      .slot_ptr_i        (slot_ptr_i),
      .load_valid_o      (load_valid_o),
      .load_engine_o     (load_engine_o),
      .load_ctx_o        (load_ctx_o),
      .load_o            (load),
      .stop_o            (stop_o),
      .ctx_free_i        (~busy_q),
      .pass_valid_i      (pass_valid_i),
      .pass_ctx_i        (pass_ctx_i),
      .first_leaf_i      (first_leaf_i),
      .yield_valid_i     (yield_valid_i),
      .yield_ctx_i       (yield_ctx_i),
      .ers_valid_o       (port_valid[CFG.NUM_ENGINES]),
      .ers_ready_i       (port_ready[CFG.NUM_ENGINES]),
      .ers_o             (port_res[CFG.NUM_ENGINES]),
      .ers_next_valid_o  (port_next_valid),
      .ers_next_slot_o   (port_next_slot),
      .events_o          (sched_events_o)
  );

  sit_llr #(
      .CFG  (CFG),
      .res_t(sit_result_t),
      .out_t(sit_llr_beat_t)
  ) u_llr (
      .clk           (clk),
      .rst_n         (rst_n),
      .applied_desc_i(applied_desc_i),
      .res_valid_i   (port_valid),
      .res_ready_o   (port_ready),
      .res_i         (port_res),
      .next_valid_i  (port_next_valid),
      .next_slot_i   (port_next_slot),
      .out_valid_o   (out_valid_o),
      .out_ready_i   (out_ready_i),
      .out_o         (out_beat),
      .events_o      (llr_events_o)
  );

  // The LLR bytes are left out, see the configuration
  assign out_tag_o        = out_beat.tag;
  assign out_erasure_o    = out_beat.erasure;
  assign out_early_stop_o = out_beat.early_stop;

endmodule
