// ============================================================================
// sit_tb_coverage.svh : Functional cover points of the top-level tests
// ============================================================================

class sit_coverage;
  // Output beat
  bit erasure;
  bit missing;
  bit early_stop;
  bit prev_dropped;
  bit last;
  bit waited;

  // Symbol shape
  int streams;
  int antennas;
  int modulation;
  int policy;
  bit soft_mode;
  bit mmse;

  // Beat of a known symbol
  int layout_bytes;
  int bank_state;

  // Complete channel matrix
  int matrix_columns;
  int matrix_streams;

  // Commit status read
  int commit_code;
  bit commit_wide;

  // K-best symbols and results
  int kbest_k;
  int kbest_lane;
  int kbest_layout;
  int kbest_outcome;
  int mode_change;

  // Bank states as the bench follows them from the ports
  localparam int BANK_DETECTED = 0;
  localparam int BANK_ERASED = 1;
  localparam int BANK_OTHER_STREAMS = 2;
  localparam int BANK_OTHER_ANTENNAS = 3;

  // K-best beats as seen at the port
  localparam int KB_DETECTED = 0;
  localparam int KB_ERASED = 1;
  localparam int KB_ERASED_SHAPE = 2;
  localparam int KB_MISSING = 3;

  localparam int TO_KBEST = 1;
  localparam int TO_DEPTH_FIRST = 2;

  covergroup cg_beat;
    cp_erasure: coverpoint erasure;
    cp_missing: coverpoint missing;
    cp_early_stop: coverpoint early_stop;
    cp_prev_dropped: coverpoint prev_dropped;
    cp_last: coverpoint last;
    cp_waited: coverpoint waited;
    x_flags: cross cp_erasure, cp_early_stop;
  endgroup

  covergroup cg_symbol;
    cp_streams: coverpoint streams {bins count[] = {[1 : 8]};}
    cp_narrow_streams: coverpoint streams {bins count[] = {[1 : 4]};}
    cp_wide_streams: coverpoint streams {bins count[] = {[5 : 8]};}
    cp_antennas: coverpoint antennas {bins count[] = {[1 : 8]};}
    cp_modulation: coverpoint modulation {bins code[] = {[0 : 6]};}
    cp_wide_modulation: coverpoint modulation {bins code[] = {[0 : 3]};}
    cp_policy: coverpoint policy {bins policy[] = {[0 : 3]};}
    cp_soft: coverpoint soft_mode;
    cp_mmse: coverpoint mmse;
    x_shape: cross cp_narrow_streams, cp_modulation;
    x_wide_shape: cross cp_wide_streams, cp_wide_modulation;
    x_streams_soft: cross cp_streams, cp_soft;
    x_streams_mmse: cross cp_streams, cp_mmse;
  endgroup

  covergroup cg_output;
    cp_layout: coverpoint layout_bytes {
      bins narrow = {BITS_PER_STR};
      bins wide = {BITS_PER_STR_WIDE};
    }
    cp_soft: coverpoint soft_mode;
    x_layout: cross cp_layout, cp_soft;
    cp_bank: coverpoint bank_state {
      bins detected = {BANK_DETECTED};
      bins erased = {BANK_ERASED};
      bins erased_other_streams = {BANK_OTHER_STREAMS};
      bins erased_other_antennas = {BANK_OTHER_ANTENNAS};
    }
  endgroup

  covergroup cg_upload;
    cp_columns: coverpoint matrix_columns {
      bins four = {NARROW_STREAMS};
      bins eight = {STREAMS};
    }
    cp_streams: coverpoint matrix_streams {bins count[] = {[1 : 8]};}
  endgroup

  covergroup cg_commit;
    cp_code: coverpoint commit_code {
      bins ok = {COMMIT_OK};
      bins strobe = {COMMIT_STROBE};
      bins pending = {COMMIT_PENDING};
      bins shape = {COMMIT_SHAPE};
      bins modulation = {COMMIT_MODULATION};
      bins noise = {COMMIT_NOISE};
      bins timing = {COMMIT_TIMING};
      bins clip = {COMMIT_CLIP};
      bins budget = {COMMIT_BUDGET};
      bins apply = {COMMIT_APPLY};
      bins wide_mod = {COMMIT_WIDE_MOD};
      bins kbest_k = {COMMIT_KBEST_K};
      bins kbest_rate = {COMMIT_KBEST_RATE};
    }
    // Checks whose rule reads streams 4 to 7 or the eight-stream limits
    cp_wide_code: coverpoint commit_code iff (commit_wide) {
      bins ok = {COMMIT_OK};
      bins shape = {COMMIT_SHAPE};
      bins modulation = {COMMIT_MODULATION};
      bins noise = {COMMIT_NOISE};
      bins budget = {COMMIT_BUDGET};
      bins wide_mod = {COMMIT_WIDE_MOD};
    }
  endgroup

  covergroup cg_kbest_symbol;
    cp_k: coverpoint kbest_k {
      bins one = {1};
      bins few = {[2 : 4]};
      bins some = {[5 : 8]};
      bins many = {[9 : 15]};
      bins all = {16};
    }
  endgroup

  covergroup cg_kbest_beat;
    cp_layout: coverpoint kbest_layout {
      bins narrow = {BITS_PER_STR};
      bins wide = {BITS_PER_STR_WIDE};
    }
    cp_outcome: coverpoint kbest_outcome {
      bins detected = {KB_DETECTED};
      bins erased = {KB_ERASED};
      bins erased_shape = {KB_ERASED_SHAPE};
      bins missing = {KB_MISSING};
    }
  endgroup

  covergroup cg_mode_change;
    cp_change: coverpoint mode_change {
      bins to_kbest = {TO_KBEST};
      bins to_depth_first = {TO_DEPTH_FIRST};
    }
  endgroup

  // Only the group of the build's lane count is built, so that the reduced
  // build of the coverage run has no bins of lanes it does not hold
  covergroup cg_lane_one;
    cp_lane: coverpoint kbest_lane {bins lane[] = {0};}
  endgroup

  covergroup cg_lane_three;
    cp_lane: coverpoint kbest_lane {bins lane[] = {[0 : 2]};}
  endgroup

  // ==========================================================================
  // Descriptor and bank tracking
  // ==========================================================================

  // Shapes are held as streams << 4 | antennas, zero for no upload
  int shadow_shape;
  int commit_shape;
  bit shadow_wide;
  bit commit_open;
  bit commit_new_channel;
  int commit_apply;
  bit read_open;
  bit pending;
  bit pending_new_channel;
  int pending_apply;
  bit applied_any;
  int next_symbol;
  int active_bank;
  int bank_shape[2];
  bit target_taken;
  int symbol_bank_shape[int];

  // Policy of the shadow, the pending descriptor and the last symbol
  int shadow_policy;
  int commit_policy;
  int pending_policy;
  int applied_policy;
  bit policy_known;

  // Lane loads rebuilt from the dispatch rules, one lane count per build
  int lanes;
  bit lane_used[3];
  int unsigned lane_load[3];

  // The lane bins also go to the log, because the full configuration runs
  // on a simulator build that writes no coverage database
  string lane_group;
  int unsigned lane_hits[3];

  // Channel framing
  bit upload_open;
  int upload_columns;
  int upload_streams;
  int next_column;

  function new(int lane_count = 1);
    cg_beat   = new();
    cg_symbol = new();
    cg_output = new();
    cg_upload = new();
    cg_commit = new();
    cg_kbest_symbol = new();
    cg_kbest_beat = new();
    cg_mode_change = new();
    if (lane_count == 1) cg_lane_one = new();
    else cg_lane_three = new();
    lanes = lane_count;
    lane_group = (lane_count == 1) ? "cg_lane_one" : "cg_lane_three";
    lane_hits = '{0, 0, 0};
    $display("cover group: %s.cp_lane, lanes 0 to %0d", lane_group, lane_count - 1);
    on_reset();
  endfunction

  function void on_reset();
    shadow_shape = 0;
    commit_shape = 0;
    shadow_wide = 1'b0;
    commit_wide = 1'b0;
    commit_open = 1'b0;
    read_open = 1'b0;
    pending = 1'b0;
    applied_any = 1'b0;
    next_symbol = 0;
    active_bank = 1;
    bank_shape = '{0, 0};
    target_taken = 1'b0;
    symbol_bank_shape.delete();
    upload_open = 1'b0;
    upload_columns = 0;
    next_column = 0;
    shadow_policy = 0;
    commit_policy = 0;
    policy_known = 1'b0;
    lane_used = '{0, 0, 0};
  endfunction

  // ==========================================================================
  // Register accesses
  // ==========================================================================

  function void apb_setup(bit write, int addr, int data, int strb);
    int offset = addr & 'hFFC;
    commit_open = 1'b0;
    if (write && offset == REG_CFG && strb[0]) begin
      shadow_shape = ((data & 'hF) << 4) | ((data >> 4) & 'hF);
      shadow_wide = ((data & 'hF) > NARROW_STREAMS);
    end
    if (write && offset == REG_CFG && strb[1]) shadow_policy = (data >> 12) & 3;
    if (write && offset == REG_COMMIT) begin
      commit_open = 1'b1;
      commit_new_channel = data[16];
      commit_apply = data & 'hFFFF;
      commit_wide = shadow_wide;
      commit_policy = shadow_policy;
    end
    read_open = !write && offset == REG_COMMIT_STATUS;
  endfunction

  function void apb_done(bit slverr, int rdata);
    if (commit_open && !slverr) begin
      commit_shape = shadow_shape;
      pending = 1'b1;
      pending_new_channel = commit_new_channel;
      pending_apply = commit_apply;
      pending_policy = commit_policy;
    end
    if (read_open && !slverr) begin
      commit_code = rdata & 'hF;
      cg_commit.sample();
    end
    commit_open = 1'b0;
    read_open = 1'b0;
  endfunction

  // ==========================================================================
  // Input beats
  // ==========================================================================

  function void sample_input(bit [S_USER_W-1:0] tuser);
    if (tuser[0]) channel_beat(tuser);
    else if (tuser[1]) symbol_start();
  endfunction

  // Uploads take the stream count of the last accepted commit at their first
  // beat, and a matrix is counted once its last column has arrived in order
  function void channel_beat(bit [S_USER_W-1:0] tuser);
    int column = int'({tuser[TU_COL_HI], tuser[5:4]});
    if (column == 0) begin
      if (tuser[2]) begin
        upload_open = 1'b1;
        upload_streams = commit_shape >> 4;
        upload_columns = (upload_streams > NARROW_STREAMS) ? STREAMS : NARROW_STREAMS;

        // The bank that is not active is free or draining from a flip until
        // an upload starts on it, and a draining bank holds the first beat
        // until it is free. After that start it is loading or loaded, so
        // every further upload before the next flip is refused with a bank
        // error and leaves the bank's shape alone.
        if (!target_taken) begin
          bank_shape[1-active_bank] = commit_shape;
          target_taken = 1'b1;
        end
      end
      next_column = upload_open ? 1 : 0;
      if (upload_open && tuser[3]) upload_open = 1'b0;
    end else if (next_column != 0 && column == next_column) begin
      next_column++;
      if (next_column == upload_columns) begin
        matrix_columns = upload_columns;
        matrix_streams = upload_streams;
        cg_upload.sample();
        next_column = 0;
      end
    end else begin
      next_column = 0;
    end
  endfunction

  // A start without any descriptor is discarded and takes no index
  function void symbol_start();
    if (!applied_any && !pending) return;
    if (pending && (!applied_any || ((next_symbol - pending_apply) & 'hFFFF) < 'h8000)) begin
      pending = 1'b0;
      applied_any = 1'b1;
      if (pending_new_channel) begin
        active_bank = 1 - active_bank;
        target_taken = 1'b0;
      end
      if (policy_known && ((pending_policy == BUDGET_POLICY_KBEST) !=
                           (applied_policy == BUDGET_POLICY_KBEST))) begin
        mode_change = (pending_policy == BUDGET_POLICY_KBEST) ? TO_KBEST : TO_DEPTH_FIRST;
        cg_mode_change.sample();
      end
      applied_policy = pending_policy;
      policy_known = 1'b1;
    end
    symbol_bank_shape[next_symbol] = bank_shape[active_bank];
    next_symbol = (next_symbol + 1) & 'hFFFF;
  endfunction

  // ==========================================================================
  // Output beats and symbols
  // ==========================================================================

  function void sample_beat(bit [31:0] tuser, bit tlast, bit was_waiting);
    erasure = tuser[26];
    missing = tuser[27];
    early_stop = tuser[28];
    prev_dropped = tuser[29];
    last = tlast;
    waited = was_waiting;
    cg_beat.sample();
  endfunction

  // One sample per shown beat of a symbol the bench built
  function void sample_output(sit_desc desc, int symbol_index, bit erased);
    int bank = symbol_bank_shape.exists(symbol_index) ? symbol_bank_shape[symbol_index] : 0;
    soft_mode = desc.soft_en;
    layout_bytes = erased ? 0 : desc.bytes_per_stream();
    if (!erased) bank_state = BANK_DETECTED;
    else if (bank == 0) bank_state = BANK_ERASED;
    else if ((bank >> 4) != int'(desc.n_streams)) bank_state = BANK_OTHER_STREAMS;
    else if ((bank & 'hF) != int'(desc.n_antennas)) bank_state = BANK_OTHER_ANTENNAS;
    else bank_state = BANK_ERASED;
    cg_output.sample();
  endfunction

  // Beat of a K-best symbol. A vector is loaded at its K-best dispatch
  // time into the lowest lane not loaded in the 15 cycles before, and every
  // result shown without an erasure was loaded, so the lanes are rebuilt
  // from the loads in slot order.
  function void sample_kbest_beat(sit_desc desc, int symbol_index, bit erased, bit missed,
                                  bit timed, int unsigned t_kb);
    int bank = symbol_bank_shape.exists(symbol_index) ? symbol_bank_shape[symbol_index] : 0;
    kbest_layout = erased ? 0 : desc.bytes_per_stream();
    if (!erased) kbest_outcome = KB_DETECTED;
    else if (missed) kbest_outcome = KB_MISSING;
    else if (bank != 0 && bank != ((int'(desc.n_streams) << 4) | int'(desc.n_antennas)))
      kbest_outcome = KB_ERASED_SHAPE;
    else kbest_outcome = KB_ERASED;
    cg_kbest_beat.sample();
    if (erased || !timed) return;
    kbest_lane = -1;
    for (int i = 0; i < lanes && i < 3; i++) begin
      if (!lane_used[i] || int'(t_kb - lane_load[i]) >= KBEST_FRAME) begin
        kbest_lane = i;
        break;
      end
    end
    if (kbest_lane < 0) return;
    lane_used[kbest_lane] = 1'b1;
    lane_load[kbest_lane] = t_kb;
    if (lanes == 1) cg_lane_one.sample();
    else cg_lane_three.sample();
    if (lane_hits[kbest_lane] == 0)
      $display("cover bin: %s.cp_lane.lane[%0d] first hit", lane_group, kbest_lane);
    lane_hits[kbest_lane]++;
  endfunction

  // One sample per used stream of a detected symbol
  function void sample_symbol(sit_desc desc);
    streams = desc.n_streams;
    antennas = desc.n_antennas;
    policy = desc.budget_policy;
    soft_mode = desc.soft_en;
    mmse = desc.mmse_en;
    if (desc.budget_policy == BUDGET_POLICY_KBEST) begin
      kbest_k = desc.kbest_k;
      cg_kbest_symbol.sample();
    end
    for (int k = 0; k < int'(desc.n_streams) && k < STREAMS; k++) begin
      modulation = desc.modulation[k];
      cg_symbol.sample();
    end
  endfunction
endclass
