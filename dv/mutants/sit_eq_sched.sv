// ============================================================================
// sit_eq_sched.sv : Dispatch unit with the engines' free flags
// ============================================================================

module sit_eq_sched
  import sit_pkg::*;
#(
    parameter int unsigned ENGINES = 2,
    parameter int unsigned CONTEXTS = 4,
    parameter int unsigned QUEUE_DEPTH = 64,
    parameter int unsigned ERS_DEPTH = 4,
    parameter bit REGISTERED = 1'b1,
    parameter sit_cfg_t CFG = '{
        NUM_ENGINES: ENGINES,
        NUM_CONTEXTS: CONTEXTS,
        MAX_STREAMS: 4,
        MAX_ANTENNAS: 8,
        NUM_SUBCARRIERS: 64,
        QUEUE_DEPTH: QUEUE_DEPTH,
        ROB_DEPTH: 64,
        ROB_SLACK: 16,
        CHAN_FIFO_MATRICES: 2,
        DATA_FIFO_VECTORS: 8,
      NUM_LANES: 1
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
    output logic                                                                 ers_valid_o,
    input  logic                                                                 ers_ready_i,
    output sit_result_t                                                          ers_o,
    output sit_events_t                                                          events_o
);

  // The engines are replaced by their busy flags, which share the unit's
  // reset and take any value after it, as the engine's context free output
  // is the inverse of a busy register that resets to zero. Without
  // REGISTERED the flags are free inputs, as seen by the unit alone.
  logic [CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] busy_q;
  logic [CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] ctx_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_next_i;
    end
  end

  assign ctx_free = REGISTERED ? ~busy_q : ~busy_next_i;

  // The erasure queue is reduced as the engines and the vector queue are.
  // At 128 entries they form one partition, which SAT did not settle in its
  // minute and SMT had not settled after 13 minutes.
  //
  // Only the tag and the level count of a load are brought out. The other
  // load fields are formed by the prepare pipeline alone and reach no
  // control, and with them the proof runs past its time limit. The
  // per-engine copies of the level count and slot are left open, since
  // they equal the fields of the load in every cycle.
  sit_ctx_load_t load;

  assign load_tag_o    = load.tag;
  assign load_levels_o = load.n_levels;

  sit_sched #(
      .CFG      (CFG),
      .vec_t    (sit_rvec_t),
      .load_t   (sit_ctx_load_t),
      .res_t    (sit_result_t),
      .ERS_DEPTH(ERS_DEPTH)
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
      .load_levels_o     (),
      .load_slot_o       (),
      .stop_o            (stop_o),
      .ctx_free_i        (ctx_free),
      .pass_valid_i      (pass_valid_i),
      .pass_ctx_i        (pass_ctx_i),
      .first_leaf_i      (first_leaf_i),
      .yield_valid_i     (yield_valid_i),
      .yield_ctx_i       (yield_ctx_i),
      .ers_valid_o       (ers_valid_o),
      .ers_ready_i       (ers_ready_i),
      .ers_o             (ers_o),
      .events_o          (events_o)
  );

endmodule
