// ============================================================================
// sit_tests_budget.svh : Pooled budget, channel path and graceful limits
// ============================================================================

localparam int POOL_EXHAUSTED_COUNTER = 15;

import "DPI-C" function void sit_model_budget_pulses(
  output int total,
  output int most_in_one_cycle
);
import "DPI-C" function int sit_model_stale_writes();
import "DPI-C" function void sit_model_keep_reference(input int enable);
import "DPI-C" function int sit_model_reference_bits(
  input  int          sym_idx,
  input  int          vec_idx,
  output bit   [47:0] bits
);
import "DPI-C" function void sit_model_shadow_unlimited(input int enable);
import "DPI-C" function int sit_model_variant_add(
  input int llr_word,
  input int cfg_set
);
import "DPI-C" function int sit_model_variant_reference_bits(
  input  int        index,
  input  int        sym_idx,
  input  int        vec_idx,
  output bit [47:0] bits
);
import "DPI-C" function int sit_model_variant_bits(
  input  int        index,
  input  int        sym_idx,
  input  int        vec_idx,
  output bit [47:0] bits,
  output int        erased
);
import "DPI-C" function void sit_model_variant_ends(
  input  int index,
  output int finished,
  output int deadline,
  output int budget,
  output int stopped_phase1,
  output int stopped_phase2
);
import "DPI-C" function void sit_model_yields(
  output int yields,
  output int yield_stops
);
import "DPI-C" function void sit_model_variant_yields(
  input  int index,
  output int yields,
  output int yield_stops
);
import "DPI-C" function int sit_model_shadow_bits(
  input  int          sym_idx,
  input  int          vec_idx,
  output bit   [47:0] bits,
  output int          erased
);

// ============================================================================
// Common steps
// ============================================================================

virtual class sit_budget_test extends sit_test;
  // +MAX_ERRORS raises the scoreboard's error limit, so that a run against a
  // design that differs from the model still reaches the checks at its end
  function new(sit_env test_env);
    super.new(test_env);
    void'($value$plusargs("MAX_ERRORS=%d", env.sb.max_errors));
  endfunction

  function sit_desc pooled(sit_desc base, int pool, int cap = 65535);
    sit_desc desc = base.copy();
    desc.budget_policy = 2;
    desc.pool = pool;
    desc.cap = cap;
    return desc;
  endfunction

  function int reserve(sit_desc desc);
    return 2 * int'(desc.n_streams) * int'(desc.n_vec);
  endfunction

  task report_pulses();
    int total;
    int most;
    sit_model_budget_pulses(total, most);
    $display(
        "model: %0d budget pulses, at most %0d in one cycle, counters budget=%0d pool_exhausted=%0d deadline=%0d late_dispatch=%0d missing=%0d",
        total, most, sit_model_counter(CNT_BUDGET_IDX), sit_model_counter(POOL_EXHAUSTED_COUNTER),
        sit_model_counter(CNT_DEADLINE_IDX), sit_model_counter(CNT_LATE_IDX),
        sit_model_counter(CNT_MISSING_IDX));
  endtask
endclass

// ============================================================================
// Consecutive symbols, two in flight, pools of several sizes
// ============================================================================

// Symbols follow back to back, so each pool is loaded while the other
// symbol still searches. The pools go from a moderate size to the reserve
// itself, then to an inactive pool under the cap policy and a large one.
class test_pool_consecutive extends sit_budget_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   base = plain(4, 4, MOD_QAM64, 700, 8, 32);
    sit_desc   moderate = pooled(base, reserve(base) + 300);
    sit_desc   tight = pooled(base, reserve(base));
    sit_desc   capped = base.copy();
    sit_desc   roomy = pooled(base, 20000);
    sit_symbol sym;
    capped.budget_policy = 1;
    capped.cap = 40;
    capped.pool = 1;

    switch_channel(moderate, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(moderate, 0.25, 0, 1'b0);
    env.wait_started(sym);
    env.commit_ok(tight, 2, 1'b0);
    for (int s = 0; s < 2; s++) sym = env.symbol(tight, 0.25, 0, 1'b0);
    env.wait_started(sym);
    env.commit_ok(capped, 4, 1'b0);
    sym = env.symbol(capped, 0.25, 0, 1'b0);
    env.wait_started(sym);
    env.commit_ok(roomy, 5, 1'b0);
    for (int s = 0; s < 2; s++) sym = env.symbol(roomy, 0.25, 0, 1'b0);
    env.drain();

    report_pulses();
    expect_counter(POOL_EXHAUSTED_COUNTER, 2, 1'b0);
    expect_counter(CNT_BUDGET_IDX, 1, 1'b0);
    expect_counter(CNT_MISSING_IDX, 0);
    expect_counter(CNT_LATE_RES_IDX, 0);
  endtask
endclass

// ============================================================================
// Pools after a skipped symbol
// ============================================================================

// Design review row 9. A symbol whose only beat is discarded is still
// admitted, so its pool is loaded with the reserve of vectors that never
// come. The symbols around it must keep their own pools, chosen by the bit
// that toggles at every admission. A start before any descriptor is
// discarded and toggles nothing.
class test_rev9_pool_skip extends sit_budget_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   base = plain(4, 4, MOD_QAM64, 600, 8, 24);
    sit_desc   desc = pooled(base, reserve(base) + 150);
    sit_symbol sym;
    sit_symbol skipped;

    env.data_beat(0, 1'b1);
    switch_channel(desc, 2, 0);
    sym = env.symbol(desc, 0.25, 0, 1'b0);

    // Admitted, then its beat is out of range: every vector missing
    skipped = env.build_symbol(desc, 0.0, 1'b0);
    env.push_vector(skipped, 0, 0, 1'b1, int'(desc.n_vec));

    sym = env.symbol(desc, 0.25, 0, 1'b0);
    sym = env.symbol(desc, 0.25, 0, 1'b0, 0, 5, 12);
    sym = env.symbol(desc, 0.25, 0, 1'b0);
    env.drain();

    report_pulses();
    expect_counter(CNT_FRAMING_IDX, 2);
    expect_counter(CNT_MISSING_IDX, int'(desc.n_vec) + 8);
    expect_counter(POOL_EXHAUSTED_COUNTER, 1, 1'b0);
    expect_counter(CNT_BUDGET_IDX, 1, 1'b0);
  endtask
endclass

// ============================================================================
// One pool stop for all 64 contexts at C = 4
// ============================================================================

// Design review row 2. Long 4096-QAM searches fill every context before the
// pool runs out, so the exhaustion pulses all 64 contexts in one cycle. Every
// stopped result must still reach its slot.
class test_rev2_pool_stop_all extends sit_budget_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        contexts = int'(env.cfg.NUM_ENGINES * env.cfg.NUM_CONTEXTS);
    int        vectors = (env.cfg.NUM_SUBCARRIERS >= 256) ? 256 : int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   base = plain(4, 4, MOD_QAM4096, 1000, 4, vectors);
    sit_desc   desc = pooled(base, reserve(base) + 4000);
    sit_symbol sym;
    int        total;
    int        most;

    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) begin
      sym = env.symbol(desc, 0.5, 0, 1'b0);
      sym.expect_valid = 1'b1;
    end
    env.drain();

    report_pulses();
    sit_model_budget_pulses(total, most);
    if (most != contexts)
      env.sb.fail($sformatf(
                  "at most %0d contexts stopped by the pool in one cycle, not all %0d",
                  most,
                  contexts
                  ));
    expect_counter(POOL_EXHAUSTED_COUNTER, 2);
    expect_counter(CNT_LATE_IDX, 0);
    expect_counter(CNT_LATE_RES_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Pool exhausted before any counter-hypothesis (soft output)
// ============================================================================

// A pool of exactly the reserve is exhausted as it is loaded, so every
// context is stopped right after its first leaf, before a single
// counter-hypothesis is found. Both early-stop modes are run.
class test_pool_first_leaf_soft extends sit_budget_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   base = plain(4, 4, MOD_QAM16, 600, 8, 32);
    sit_desc   clipped;
    sit_desc   kept;
    sit_symbol sym;
    base.soft_en = 1'b1;
    clipped = pooled(base, reserve(base));
    kept = clipped.copy();
    kept.early_keep = 1'b1;

    switch_channel(clipped, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(clipped, 0.2, 0, 1'b0);
    env.wait_started(sym);
    env.commit_ok(kept, 2, 1'b0);
    for (int s = 0; s < 2; s++) sym = env.symbol(kept, 0.2, 0, 1'b0);
    env.drain();

    report_pulses();
    expect_counter(POOL_EXHAUSTED_COUNTER, 4);
    expect_counter(CNT_BUDGET_IDX, 1, 1'b0);
    expect_counter(CNT_NO_LEAF_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Per-vector cap and pool together
// ============================================================================

// The cap stops single searches while the pool of the symbol drains, then
// the pool stops the rest. A cap-policy symbol with a tiny pool follows,
// whose pool is inactive and must never stop anything.
class test_pool_with_cap extends sit_budget_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   base = plain(4, 4, MOD_QAM64, 800, 8, 32);
    sit_desc   both = pooled(base, reserve(base) + 100, 16);
    sit_desc   capped = base.copy();
    sit_symbol sym;
    int        exhausted;
    int        after;
    capped.budget_policy = 1;
    capped.cap = 16;
    capped.pool = 0;

    switch_channel(both, 2, 0);
    for (int s = 0; s < 3; s++) sym = env.symbol(both, 0.3, 0, 1'b0);
    env.wait_started(sym);
    env.commit_ok(capped, 3, 1'b0);
    env.drain();
    env.read(REG_COUNTER_0 + 4 * POOL_EXHAUSTED_COUNTER, exhausted);
    for (int s = 0; s < 2; s++) sym = env.symbol(capped, 0.3, 0, 1'b0);
    env.drain();

    report_pulses();
    env.read(REG_COUNTER_0 + 4 * POOL_EXHAUSTED_COUNTER, after);
    if (exhausted < 1) env.sb.fail("no pool exhausted under the pooled policy");
    if (after != exhausted)
      env.sb.fail($sformatf("%0d pools exhausted under the cap policy", after - exhausted));
    expect_counter(CNT_BUDGET_IDX, 1, 1'b0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Reset values and the pool check of a commit
// ============================================================================

// The budget fields reset to the pooled policy with the default pool and
// cap. A commit under the pooled policy needs a pool of at least the
// first-leaf reserve of the whole symbol, 2 N_s N_vec, here for a full
// symbol. The cap policy takes any pool.
class test_pool_commit_check extends sit_budget_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task try_commit(sit_desc desc, int expected_code);
    bit slverr;
    int code;
    env.program_shadow(desc);
    env.apb.write(REG_COMMIT, 0, slverr);
    env.read(REG_COMMIT_STATUS, code);
    if (slverr != (expected_code != COMMIT_OK) || code != expected_code)
      env.sb.fail($sformatf(
                  "commit gave pslverr %0d code %0d, expected code %0d: %s",
                  slverr,
                  code,
                  expected_code,
                  desc.describe()
                  ));
  endtask

  task expect_reset(int addr, int expected);
    int value;
    env.read(addr, value);
    if (value != expected)
      env.sb.fail($sformatf("register 0x%03h reads 0x%08h after reset, expected 0x%08h", addr,
                            value, expected));
  endtask

  task body();
    int        full = int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   base = plain(4, 4, MOD_QAM16, 400, 4, full);
    sit_desc   desc;
    sit_symbol sym;

    expect_reset(REG_CFG, 'h00002000);
    expect_reset(REG_CAP, 'h0000FFFF);
    expect_reset(REG_POOL, 'h00019000);

    try_commit(pooled(base, reserve(base) - 1), COMMIT_BUDGET);
    try_commit(pooled(base, 0), COMMIT_BUDGET);
    try_commit(pooled(base, reserve(base), 7), COMMIT_BUDGET);
    desc = base.copy();
    desc.budget_policy = 1;
    desc.cap = 8;
    desc.pool = 0;
    try_commit(desc, COMMIT_OK);
    env.reset();
    env.program_labels();

    // Smallest pool accepted, then detection with it
    desc = pooled(plain(4, 4, MOD_QAM16, 400, 8, 16), 0);
    desc.pool = reserve(desc);
    switch_channel(desc, 2, 0);
    sym = env.symbol(desc, 0.1, 0, 1'b0);
    env.drain();
    expect_counter(POOL_EXHAUSTED_COUNTER, 1);
  endtask
endclass

// ============================================================================
// Matrices of a discarded upload against a bank that drained
// ============================================================================

// Design review row 19. Upload U2 opens on bank 1 and is left open while a
// flip makes bank 1 active. More of its matrices are sent, so the QR unit is
// full of them when the next flip makes bank 1 draining and U2 discarded.
// Bank 1 then drains at once and upload U3 starts there. A U2 matrix that
// left the QR unit after U3 started would mark a subcarrier of U3 valid or
// overwrite it. U3 covers subcarriers 0 to 11 only, so vectors 12 to 15
// must be erased as channel-not-ready and the others detected on U3.
class test_rev19_discarded_matrix extends sit_budget_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 400, 8, 16);
    sit_matrix second[$];
    sit_matrix third[$];
    sit_symbol sym;
    int        stale;

    // U1 on bank 0, symbol 0 detected on it
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    sym.expect_valid = 1'b1;
    env.wait_started(sym);

    // U2 opens on bank 1, and symbol 1 flips to it while it is open
    env.commit_ok(desc, 1, 1'b1);
    env.new_channel(16, 2, second);
    for (int m = 0; m < 6; m++) begin
      for (int j = 0; j < 4; j++) env.src.push(env.column_beat(second[m], j, m == 0, 1'b0, 0));
    end
    sym = env.symbol(desc, 0.0, 0, 1'b0);
    env.wait_started(sym);
    env.commit_ok(desc, 2, 1'b1);

    // More of U2 into the QR unit, a partial matrix, then the flip symbol
    for (int m = 6; m < 13; m++) begin
      for (int j = 0; j < 4; j++) env.src.push(env.column_beat(second[m], j, 1'b0, 1'b0, 0));
    end
    for (int j = 0; j < 3; j++) env.src.push(env.column_beat(second[13], j, 1'b0, 1'b0, 0));
    sym = env.symbol(desc, 0.0, 0, 1'b0);

    // Rest of U2 after the flip, dropped
    env.src.push(env.column_beat(second[13], 3, 1'b0, 1'b0, 0));
    for (int m = 14; m < 16; m++) begin
      for (int j = 0; j < 4; j++) env.src.push(env.column_beat(second[m], j, 1'b0, m == 15, 0));
    end
    env.wait_started(sym);

    // U3 on bank 1 once it is free, then symbol 3 on it
    env.new_channel(12, 1, third);
    env.upload(third);
    env.commit_ok(desc, 3, 1'b1);
    env.use_channel(third);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();

    stale = sit_model_stale_writes();
    if (stale != 0) env.sb.fail($sformatf("model wrote %0d stale channel results", stale));
    expect_counter(CNT_CNR_IDX, 16 + 16 + 4);
    expect_counter(CNT_FRAMING_IDX, 0);
    expect_counter(CNT_BANK_IDX, 0);
    expect_counter(CNT_HOLD_IDX, 1, 1'b0);
    report_pulses();
  endtask
endclass

// ============================================================================
// Yield stops with every context busy
// ============================================================================

// Soft 16-QAM searches with a clip of 100 at little noise finish phase 1
// in a few passes and then run far past their first leaf, so at C = 16 all
// eight contexts are soon busy and the queue head waits. The first symbols
// have a pool that never runs out, so phase-2 searches give way to the
// head. The next pool is exhausted part way through, and a symbol under the
// cap policy follows, whose inactive pool must yield nothing. Every beat is
// compared with the model.
class test_pool_yield extends sit_budget_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        vectors = int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   base = plain(4, 4, MOD_QAM16, 1600, 16, vectors);
    sit_desc   roomy;
    sit_desc   tight;
    sit_desc   capped;
    sit_symbol sym;
    int        yields;
    int        yield_stops;
    int        pooled_yields;
    int        finished;
    int        deadline;
    int        budget;
    int        phase1;
    int        phase2;
    base.soft_en = 1'b1;
    roomy = pooled(base, 1000000);
    tight = pooled(base, reserve(base) + 1500);
    capped = base.copy();
    capped.budget_policy = 1;
    capped.cap = 65535;
    capped.pool = 1000000;

    switch_channel(roomy, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(roomy, 0.05, 0, 1'b0);
    env.wait_started(sym);
    env.commit_ok(tight, 2, 1'b0);
    sym = env.symbol(tight, 0.05, 0, 1'b0);
    env.drain();
    sit_model_yields(pooled_yields, yield_stops);

    env.commit_ok(capped, 3, 1'b0);
    sym = env.symbol(capped, 0.05, 0, 1'b0);
    env.drain();

    report_pulses();
    sit_model_yields(yields, yield_stops);
    sit_model_search_ends(finished, deadline, budget, phase1, phase2);
    $display(
        "pool_yield: model %0d yields, %0d searches ended by a yield; %0d finished, %0d deadline stops, %0d budget stops, %0d stopped in phase 1, %0d in phase 2",
        yields, yield_stops, finished, deadline, budget, phase1, phase2);
    if (pooled_yields == 0) env.sb.fail("no yield under the pooled policy");
    if (yields != pooled_yields)
      env.sb.fail($sformatf("%0d yields under the cap policy", yields - pooled_yields));
    expect_counter(CNT_BUDGET_IDX, yield_stops, 1'b0);
    expect_counter(POOL_EXHAUSTED_COUNTER, 1);
    expect_counter(CNT_LATE_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Graceful limits: BER under the default budget
// ============================================================================

// Beat capture and descriptor programming shared by the graceful-limits tests
virtual class sit_graceful_test extends sit_budget_test;
  bit [ 31:0] seen_user[$];
  bit [383:0] seen_data[$];

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  // Beats are kept and scored after the drain, when the models have shown
  // the same slots
  task watch();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.live() && env.out_vif.tvalid && env.out_vif.tready) begin
        seen_user.push_back(env.out_vif.tuser);
        seen_data.push_back(env.out_vif.tdata);
      end
    end
  endtask

  // The budget fields keep their reset values, BUDGET taken from CFG
  task program_descriptor(sit_desc desc, int cfg_reset, int apply_idx, bit new_channel);
    int mod_word = 0;
    bit slverr;
    for (int k = 0; k < 4; k++) mod_word |= (desc.modulation[k] & 7) << (4 * k);
    env.write(REG_CFG,
              (desc.n_streams & 7) | ((desc.n_antennas & 'hF) << 4)
              | (int'(desc.mmse_en) << 8) | (int'(desc.soft_en) << 9) | (cfg_reset & 'h3000));
    env.write(REG_MOD, mod_word);
    for (int k = 0; k < 4; k++) env.write(REG_SIGMA2_0 + 4 * k, desc.sigma2[k] & 'hFFFFF);
    env.write(REG_LLR, (desc.llr_scale & 'hFFFF) | ((desc.llr_clip & 'h7F) << 16));
    env.write(REG_LATENCY, desc.latency_d & 'hFFFF);
    env.write(REG_CADENCE, (desc.cadence_c & 'hFF) | ((desc.n_vec & 'h7FF) << 16));
    env.apb.write(REG_COMMIT, (apply_idx & 'hFFFF) | (int'(new_channel) << 16), slverr);
    if (slverr)
      env.sb.fail($sformatf("commit with the default budget refused: %s", desc.describe()));
  endtask
endclass

// 4x4 64-QAM in soft mode with the budget fields at their reset values (the
// pooled policy, the default pool and cap). Symbols of 1,024 vectors at
// C = 6 (the throughput target's rate) are offered back to back on a
// Rayleigh channel (entries CN(0, 0.25), so four unit-energy streams give
// unit power per antenna) at each SNR point. The bit error rate of the LLR
// signs against the sent bits is compared with that of a second model that
// takes the same calls with the budget policy set to unlimited. That model
// has the same deadlines and no pool, so it is not the unlimited budget of
// the target. The BER of the model's search without any stop is printed
// beside it. D is long enough that, past the first vectors, the slot gate
// of the reorder buffer rather than D bounds how early a vector can be
// dispatched. The sent bits come from the bench's own vector builder, and
// an erased beat counts all its bits as errors.
class test_graceful extends sit_graceful_test;
  string       target_name;
  real         snr_points       [$];
  int          symbols_per_point;
  real         ratio_limit;

  int          point_of         [int];
  sit_symbol   sent             [int];
  int          bits             [$];
  int          errors           [$];
  int          no_pool_errors   [$];
  int          unstopped_errors [$];
  int          erased           [$];
  int          no_pool_erased   [$];
  int          unreferenced;

  function new(sit_env test_env, string name);
    super.new(test_env);
    target_name = name;
    snr_points = '{22.0, 24.0, 26.0};
    symbols_per_point = 2;
    ratio_limit = 1.2;
  endfunction

  function void score(bit [31:0] tuser, bit [383:0] tdata);
    int          sym = int'(tuser[15:0]);
    int          vec = int'(tuser[25:16]);
    int          point;
    int          shadow_erased;
    bit   [47:0] no_pool_bits;
    bit   [47:0] unstopped_bits;
    sit_vector   vector;
    if (!point_of.exists(sym)) return;
    point = point_of[sym];
    vector = sent[sym].vectors[vec];
    if (sit_model_shadow_bits(sym, vec, no_pool_bits, shadow_erased) == 0 ||
        sit_model_reference_bits(sym, vec, unstopped_bits) == 0) begin
      unreferenced++;
      return;
    end
    if (tuser[26]) erased[point]++;
    if (shadow_erased != 0) no_pool_erased[point]++;
    for (int b = 0; b < 48; b++) begin
      byte value;
      if (vector.tx_bit[b] < 0) continue;
      value = byte'(tdata[8*b+:8]);
      bits[point]++;
      if (tuser[26] || value == 0 || int'(value < 0) != vector.tx_bit[b]) errors[point]++;
      if (shadow_erased != 0 || int'(no_pool_bits[b]) != vector.tx_bit[b])
        no_pool_errors[point]++;
      if (int'(unstopped_bits[b]) != vector.tx_bit[b]) unstopped_errors[point]++;
    end
  endfunction

  task body();
    int          vectors = int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc     base = plain(4, 4, MOD_QAM64, 2000, 6, vectors);
    sit_matrix   matrices[$];
    int          cfg_reset;
    int          cap;
    int          pool;
    real         ber;
    real         no_pool_ber;
    real         unstopped_ber;
    real         ratio;
    int unsigned started_at;

    // Runs to the end so that the figures are printed even when beats
    // differ from the model; every difference still counts as an error.
    env.sb.max_errors = 1 << 30;

    // The second model must see the history from a reset on
    sit_model_keep_reference(1);
    sit_model_shadow_unlimited(1);
    env.reset();
    env.program_labels();

    base.soft_en = 1'b1;
    env.read(REG_CFG, cfg_reset);
    env.read(REG_CAP, cap);
    env.read(REG_POOL, pool);
    base.budget_policy = (cfg_reset >> 12) & 3;
    base.cap = cap;
    base.pool = pool;
    started_at = env.ctl.cycle;
    fork
      watch();
    join_none

    foreach (snr_points[p]) begin
      sit_desc   desc = base.copy();
      real       noise_power = 1.0 / $pow(10.0, snr_points[p] / 10.0);
      real       noise = $sqrt(noise_power / 2.0);
      sit_symbol sym;
      foreach (desc.sigma2[k]) desc.sigma2[k] = int'(noise_power * 65536.0 + 0.5);
      bits.push_back(0);
      errors.push_back(0);
      no_pool_errors.push_back(0);
      unstopped_errors.push_back(0);
      erased.push_back(0);
      no_pool_erased.push_back(0);
      program_descriptor(desc, cfg_reset, env.next_sym, p == 0);
      if (p == 0) begin
        env.new_channel(vectors, 2, matrices);
        env.upload(matrices);
        env.use_channel(matrices);
      end
      $display("graceful: SNR %0.1f dB, %s", snr_points[p], desc.describe());
      for (int s = 0; s < symbols_per_point; s++) begin
        sym = env.symbol(desc, noise, 0, 1'b0);
        point_of[sym.sym_idx] = p;
        sent[sym.sym_idx] = sym;
      end
      env.wait_started(sym);
    end
    env.drain();
    foreach (seen_user[i]) score(seen_user[i], seen_data[i]);

    foreach (snr_points[p]) begin
      ber = (bits[p] == 0) ? 0.0 : real'(errors[p]) / real'(bits[p]);
      no_pool_ber = (bits[p] == 0) ? 0.0 : real'(no_pool_errors[p]) / real'(bits[p]);
      unstopped_ber = (bits[p] == 0) ? 0.0 : real'(unstopped_errors[p]) / real'(bits[p]);
      ratio = (no_pool_errors[p] == 0) ? 0.0 : real'(errors[p]) / real'(no_pool_errors[p]);
      $display(
          "graceful (make test, %s): SNR %0.1f dB, %0d bits, default budget BER %0.5f (%0d errors, %0d erased beats), model with the same deadlines and no pool BER %0.5f (%0d errors, %0d erased beats), ratio %0.3f, limit %0.1f",
          target_name, snr_points[p], bits[p], ber, errors[p], erased[p], no_pool_ber,
          no_pool_errors[p], no_pool_erased[p], ratio, ratio_limit);
      $display(
          "graceful (make test, %s): SNR %0.1f dB, model search without any stop BER %0.5f (%0d errors)",
          target_name, snr_points[p], unstopped_ber, unstopped_errors[p]);
      if (no_pool_ber < 1e-3 || no_pool_ber > 1e-1)
        env.sb.fail($sformatf(
                    "SNR %0.1f dB: BER %0.5f of the model with the same deadlines and no pool outside 1e-3 to 1e-1",
                    snr_points[p],
                    no_pool_ber
                    ));
      if (no_pool_errors[p] < 100 || errors[p] < 100)
        env.sb.fail($sformatf(
                    "SNR %0.1f dB: %0d and %0d errors, fewer than 100",
                    snr_points[p],
                    errors[p],
                    no_pool_errors[p]
                    ));
      if (no_pool_errors[p] == 0 || ratio > ratio_limit)
        env.sb.fail($sformatf(
                    "SNR %0.1f dB: BER ratio %0.3f above %0.1f", snr_points[p], ratio, ratio_limit));
    end
    $display("graceful (make test, %s): %0d simulated cycles", target_name,
             env.ctl.cycle - started_at);
    if (unreferenced != 0)
      env.sb.fail($sformatf("%0d beats without a model reference", unreferenced));
  endtask
endclass

// ============================================================================
// Graceful limits target: BER against the search that nothing stops
// ============================================================================

// 4x4 64-QAM soft output at the recommended LLR operating point (LSB of
// 1/8 nat, clip 127, MMSE off), with every budget field at its reset value.
// Symbols of 1,024 vectors start exactly 6,400 cycles apart at C = 6 on one
// Rayleigh channel (entries CN(0, 0.25)). The reference is the model's
// search of the same prepared vector that no deadline, cap or pool ends,
// whose decision is exhaustive ML under the fixed-point metric. Further
// models take the same stimulus at every clip of the graceful-limits table,
// the recommended one included, and at the recommended clip with MMSE
// against their own unstopped search. Their figures come from the model
// alone and are printed as such.
class test_graceful_target extends sit_graceful_test;
  string             target_name;
  real               snr_points        [$];
  int                symbols_per_point;
  int                offer_period;
  real               ratio_limit;
  int                llr_scale;
  int                llr_clip;
  int                model_scale       [$];
  int                model_clip        [$];
  int                model_mmse        [$];

  int                point_of[int];
  sit_symbol         sent[int];
  int                bits              [$];
  int                errors            [$];
  int                ref_errors        [$];
  int                erased            [$];
  int                early             [$];
  int                model_errors      [8] [8];
  int                model_erased      [8] [8];
  int                model_ref_errors  [8] [8];
  int                unreferenced;

  function new(sit_env test_env, string name);
    super.new(test_env);
    target_name = name;
    snr_points = '{22.0, 24.0, 26.0};
    symbols_per_point = 2;
    offer_period = 6400;
    ratio_limit = 1.2;
    llr_scale = 2048;
    llr_clip = 127;
    model_scale = '{4096, 2048, 1024, 256, 2048};
    model_clip = '{127, 127, 127, 100, 127};
    model_mmse = '{0, 0, 0, 0, 1};
  endfunction

  function real nats(int scale, int clip);
    return real'(clip) * 256.0 / real'(scale);
  endfunction

  function void score(bit [31:0] tuser, bit [383:0] tdata);
    int               sym = int'(tuser[15:0]);
    int               vec = int'(tuser[25:16]);
    int               point;
    bit        [47:0] ref_bits;
    bit        [47:0] model_bits               [$];
    bit        [47:0] model_refs               [$];
    int               model_gone               [$];
    sit_vector        vector;
    if (!point_of.exists(sym)) return;
    point  = point_of[sym];
    vector = sent[sym].vectors[vec];
    if (sit_model_reference_bits(sym, vec, ref_bits) == 0) begin
      unreferenced++;
      return;
    end
    foreach (model_scale[v]) begin
      bit [47:0] variant_bits;
      int        variant_erased;
      if (sit_model_variant_bits(v, sym, vec, variant_bits, variant_erased) == 0) begin
        unreferenced++;
        return;
      end
      model_bits.push_back(variant_bits);
      model_gone.push_back(variant_erased);
      if (model_mmse[v] != 0 && sit_model_variant_reference_bits(
              v, sym, vec, variant_bits
          ) == 0) begin
        unreferenced++;
        return;
      end
      model_refs.push_back((model_mmse[v] != 0) ? variant_bits : ref_bits);
    end

    if (tuser[26]) erased[point]++;
    else if (tuser[28]) early[point]++;
    foreach (model_gone[v]) if (model_gone[v] != 0) model_erased[point][v]++;
    for (int b = 0; b < 48; b++) begin
      byte value;
      if (vector.tx_bit[b] < 0) continue;
      value = byte'(tdata[8*b+:8]);
      bits[point]++;
      if (tuser[26] || value == 0 || int'(value < 0) != vector.tx_bit[b]) errors[point]++;
      if (int'(ref_bits[b]) != vector.tx_bit[b]) ref_errors[point]++;
      foreach (model_bits[v]) begin
        if (model_gone[v] != 0 || int'(model_bits[v][b]) != vector.tx_bit[b])
          model_errors[point][v]++;
        if (int'(model_refs[v][b]) != vector.tx_bit[b]) model_ref_errors[point][v]++;
      end
    end
  endfunction

  // CFG keeps its reset budget field, and CAP and POOL are never written
  task body();
    int          vectors = int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc     base = plain(4, 4, MOD_QAM64, 2000, 6, vectors);
    sit_matrix   matrices                                        [$];
    sit_symbol   previous;
    int          cfg_reset;
    int          cap;
    int          pool;
    int          deadline_stops;
    int          budget_stops;
    int          finished;
    int          model_deadline;
    int          model_budget;
    int          stopped_phase1;
    int          stopped_phase2;
    int          yields;
    int          yield_stops;
    real         ber;
    real         ref_ber;
    real         ratio;
    int unsigned started_at;

    // Runs to the end so that the figures are printed even when beats
    // differ from the model; every difference still counts as an error.
    env.sb.max_errors = 1 << 30;

    sit_model_keep_reference(1);
    env.reset();
    foreach (model_scale[v])
      void'(sit_model_variant_add(
          (model_scale[v] & 'hFFFF) | ((model_clip[v] & 'h7F) << 16), model_mmse[v] << 8
      ));
    env.program_labels();

    base.soft_en   = 1'b1;
    base.mmse_en   = 1'b0;
    base.llr_scale = llr_scale;
    base.llr_clip  = llr_clip;
    env.read(REG_CFG, cfg_reset);
    env.read(REG_CAP, cap);
    env.read(REG_POOL, pool);
    base.budget_policy = (cfg_reset >> 12) & 3;
    base.cap = cap;
    base.pool = pool;
    started_at = env.ctl.cycle;
    fork
      watch();
    join_none

    foreach (snr_points[p]) begin
      sit_desc desc = base.copy();
      real     noise_power = 1.0 / $pow(10.0, snr_points[p] / 10.0);
      real     noise = $sqrt(noise_power / 2.0);
      foreach (desc.sigma2[k]) desc.sigma2[k] = int'(noise_power * 65536.0 + 0.5);
      bits.push_back(0);
      errors.push_back(0);
      ref_errors.push_back(0);
      erased.push_back(0);
      early.push_back(0);
      program_descriptor(desc, cfg_reset, env.next_sym, p == 0);
      if (p == 0) begin
        env.new_channel(vectors, 2, matrices);
        env.upload(matrices);
        env.use_channel(matrices);
      end
      $display("graceful target: SNR %0.1f dB, %s, scale %0d", snr_points[p], desc.describe(),
               desc.llr_scale);
      for (int s = 0; s < symbols_per_point; s++) begin
        sit_symbol sym;
        int        gap = 0;

        // A beat queued after the rising edge of cycle c transfers in
        // cycle c + 1 + gap, so the start lands one period after the last
        if (previous != null) begin
          env.wait_started(previous);
          env.wait_source_idle();
          @(posedge env.ctl.clk);
          gap = int'(previous.t0 + offer_period - env.ctl.cycle) - 1;
          if (gap < 0) gap = 0;
        end
        sym = env.symbol(desc, noise, 0, 1'b0, gap);
        point_of[sym.sym_idx] = p;
        sent[sym.sym_idx] = sym;
        previous = sym;
      end
      env.wait_started(previous);
    end
    env.drain();
    foreach (seen_user[i]) score(seen_user[i], seen_data[i]);

    env.read(REG_COUNTER_0 + 4 * CNT_DEADLINE_IDX, deadline_stops);
    env.read(REG_COUNTER_0 + 4 * CNT_BUDGET_IDX, budget_stops);
    sit_model_search_ends(finished, model_deadline, model_budget, stopped_phase1, stopped_phase2);
    sit_model_yields(yields, yield_stops);
    $display(
        "graceful target (make test, %s): block counters deadline=%0d budget=%0d; model searches %0d finished, %0d deadline stops, %0d budget stops (%0d by a yield, %0d yields), %0d stopped in phase 1, %0d in phase 2",
        target_name, deadline_stops, budget_stops, finished, model_deadline, model_budget,
        yield_stops, yields, stopped_phase1, stopped_phase2);

    foreach (snr_points[p]) begin
      ber = (bits[p] == 0) ? 0.0 : real'(errors[p]) / real'(bits[p]);
      ref_ber = (bits[p] == 0) ? 0.0 : real'(ref_errors[p]) / real'(bits[p]);
      ratio = (ref_errors[p] == 0) ? 0.0 : real'(errors[p]) / real'(ref_errors[p]);
      $display(
          "graceful target (make test, %s): SNR %0.1f dB, clip %0.1f nats, %0d bits, block BER %0.5f (%0d errors, %0d erased, %0d early-stop beats), unstopped search BER %0.5f (%0d errors), ratio %0.3f, limit %0.1f",
          target_name, snr_points[p], nats(llr_scale, llr_clip), bits[p], ber, errors[p],
          erased[p], early[p], ref_ber, ref_errors[p], ratio, ratio_limit);
      foreach (model_scale[v]) begin
        real model_ber = (bits[p] == 0) ? 0.0 : real'(model_errors[p][v]) / real'(bits[p]);
        real model_ref_ber = (bits[p] == 0) ? 0.0 : real'(model_ref_errors[p][v]) / real'(bits[p]);
        real model_ratio = (model_ref_errors[p][v] == 0) ? 0.0 :
            real'(model_errors[p][v]) / real'(model_ref_errors[p][v]);
        $display(
            "graceful target (make test, %s): SNR %0.1f dB, model only, clip %0.1f nats (scale %0d, clip %0d), MMSE %s, BER %0.5f (%0d errors, %0d erased), unstopped search BER %0.5f (%0d errors), ratio %0.3f",
            target_name, snr_points[p], nats(model_scale[v], model_clip[v]), model_scale[v],
            model_clip[v], model_mmse[v] ? "on" : "off", model_ber, model_errors[p][v],
            model_erased[p][v], model_ref_ber, model_ref_errors[p][v], model_ratio);
      end
      if (ref_ber < 1e-3 || ref_ber > 1e-1)
        env.sb.fail($sformatf(
                    "SNR %0.1f dB: reference BER %0.5f outside 1e-3 to 1e-1", snr_points[p], ref_ber
                    ));
      if (ref_errors[p] < 100)
        env.sb.fail(
            $sformatf(
            "SNR %0.1f dB: %0d reference errors, fewer than 100", snr_points[p], ref_errors[p]));
      if (ref_errors[p] == 0 || ratio > ratio_limit)
        env.sb.fail($sformatf(
                    "target missed: SNR %0.1f dB, BER ratio %0.3f above %0.1f",
                    snr_points[p],
                    ratio,
                    ratio_limit
                    ));
    end
    foreach (model_scale[v]) begin
      int variant_finished;
      int variant_deadline;
      int variant_budget;
      int variant_phase1;
      int variant_phase2;
      int variant_yields;
      int variant_yield_stops;
      sit_model_variant_ends(v, variant_finished, variant_deadline, variant_budget, variant_phase1,
                             variant_phase2);
      sit_model_variant_yields(v, variant_yields, variant_yield_stops);
      $display(
          "graceful target (make test, %s): model only, clip %0.1f nats, MMSE %s: %0d searches finished, %0d deadline stops, %0d budget stops (%0d by a yield, %0d yields), %0d stopped in phase 1, %0d in phase 2",
          target_name, nats(model_scale[v], model_clip[v]), model_mmse[v] ? "on" : "off",
          variant_finished, variant_deadline, variant_budget, variant_yield_stops, variant_yields,
          variant_phase1, variant_phase2);
    end
    $display("graceful target (make test, %s): %0d simulated cycles", target_name,
             env.ctl.cycle - started_at);
    if (unreferenced != 0)
      env.sb.fail($sformatf("%0d beats without a model reference", unreferenced));
  endtask
endclass

// ============================================================================
// Test names
// ============================================================================

function automatic sit_test sit_make_budget_test(string name, sit_env env);
  case (name)
    "pool_consecutive": begin
      test_pool_consecutive t = new(env);
      return t;
    end
    "rev9_pool_skip": begin
      test_rev9_pool_skip t = new(env);
      return t;
    end
    "rev2_pool_stop_all": begin
      test_rev2_pool_stop_all t = new(env);
      return t;
    end
    "pool_first_leaf_soft": begin
      test_pool_first_leaf_soft t = new(env);
      return t;
    end
    "pool_with_cap": begin
      test_pool_with_cap t = new(env);
      return t;
    end
    "pool_commit_check": begin
      test_pool_commit_check t = new(env);
      return t;
    end
    "rev19_discarded_matrix": begin
      test_rev19_discarded_matrix t = new(env);
      return t;
    end
    "pool_yield": begin
      test_pool_yield t = new(env);
      return t;
    end
    "graceful_qam64_4x4": begin
      test_graceful t = new(env, name);
      return t;
    end
    "graceful_target_qam64_4x4": begin
      test_graceful_target t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
