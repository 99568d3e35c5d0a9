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

  // Bank states as the bench follows them from the ports
  localparam int BANK_DETECTED = 0;
  localparam int BANK_ERASED = 1;
  localparam int BANK_OTHER_STREAMS = 2;
  localparam int BANK_OTHER_ANTENNAS = 3;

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
    cp_policy: coverpoint policy {bins policy[] = {[0 : 2]};}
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

  // Channel framing
  bit upload_open;
  int upload_columns;
  int upload_streams;
  int next_column;

  function new();
    cg_beat   = new();
    cg_symbol = new();
    cg_output = new();
    cg_upload = new();
    cg_commit = new();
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
    if (write && offset == REG_COMMIT) begin
      commit_open = 1'b1;
      commit_new_channel = data[16];
      commit_apply = data & 'hFFFF;
      commit_wide = shadow_wide;
    end
    read_open = !write && offset == REG_COMMIT_STATUS;
  endfunction

  function void apb_done(bit slverr, int rdata);
    if (commit_open && !slverr) begin
      commit_shape = shadow_shape;
      pending = 1'b1;
      pending_new_channel = commit_new_channel;
      pending_apply = commit_apply;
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

  // One sample per used stream of a detected symbol
  function void sample_symbol(sit_desc desc);
    streams = desc.n_streams;
    antennas = desc.n_antennas;
    policy = desc.budget_policy;
    soft_mode = desc.soft_en;
    mmse = desc.mmse_en;
    for (int k = 0; k < int'(desc.n_streams) && k < STREAMS; k++) begin
      modulation = desc.modulation[k];
      cg_symbol.sample();
    end
  endfunction
endclass
