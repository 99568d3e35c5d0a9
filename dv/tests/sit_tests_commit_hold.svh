// ============================================================================
// sit_tests_commit_hold.svh : Symbol starts around a commit in progress
// ============================================================================

// ============================================================================
// Shown beat
// ============================================================================

class sit_shown_beat;
  int unsigned cycle;
  int          sym;
  int          vec;
  bit          last;
  bit          erased;
endclass

// ============================================================================
// Common stimulus and checks
// ============================================================================

virtual class test_commit_hold extends sit_test;
  // A commit's pending flag is set at the edge that ends s + 84, so it is
  // first seen in s + 85 and must then stay equal for two more cycles under
  // the rule stable descriptor before a held start can transfer.
  localparam int PENDING_SEEN     = APB_DONE_COMMIT;
  localparam int STABLE_CYCLES    = 2;
  localparam int DONE_APPLY_CHECK = 3;
  localparam int IRQ_COMMIT_ERROR = 17;
  localparam int BANK_LOADED      = 2;

  sit_shown_beat shown       [$];
  int            holds       [int];
  int unsigned   commit_setup;
  int unsigned   commit_done;
  bit            commit_slverr;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  // ==========================================================================
  // Port watcher
  // ==========================================================================

  task watch();
    forever begin
      @(posedge env.ctl.clk);
      if (!env.ctl.live()) continue;

      if (env.out_vif.tvalid && env.out_vif.tready) begin
        sit_shown_beat beat = new();
        beat.cycle  = env.ctl.cycle;
        beat.sym    = int'(env.out_vif.tuser[15:0]);
        beat.vec    = int'(env.out_vif.tuser[25:16]);
        beat.erased = env.out_vif.tuser[26];
        beat.last   = env.out_vif.tlast;
        shown.push_back(beat);
      end

      if (env.in_vif.tvalid && !env.in_vif.tready && !env.in_vif.tuser[0] && env.in_vif.tuser[1]
          && env.src.current != null && env.src.current.symbol != null) begin
        int sym = env.src.current.symbol.sym_idx;
        holds[sym] = holds.exists(sym) ? holds[sym] + 1 : 1;
      end

      if (env.apb_vif.psel && env.apb_vif.pwrite && int'(env.apb_vif.paddr) == REG_COMMIT) begin
        if (!env.apb_vif.penable) begin
          commit_setup = env.ctl.cycle;
        end else if (env.apb_vif.pready) begin
          commit_done   = env.ctl.cycle;
          commit_slverr = env.apb_vif.pslverr;
        end
      end
    end
  endtask

  task start_watch();
    fork
      watch();
    join_none
  endtask

  // ==========================================================================
  // Cycle placement
  // ==========================================================================

  task now(output int unsigned cycle);
    @(posedge env.ctl.clk);
    cycle = env.ctl.cycle;
  endtask

  // Returns after the rising edge that ends the cycle before the given one.
  // An access started or a beat queued on an idle source then has its setup
  // cycle or its first offer in that cycle.
  task wait_before(int unsigned cycle);
    @(posedge env.ctl.clk);
    while (int'(cycle - env.ctl.cycle) > 1) @(posedge env.ctl.clk);
    if (int'(cycle - env.ctl.cycle) < 1)
      env.sb.fail($sformatf("planned cycle %0d had already passed", cycle));
  endtask

  function int unsigned later(int unsigned first, int unsigned second);
    return (int'(first - second) >= 0) ? first : second;
  endfunction

  // Earliest start after a symbol by the rule windows in order
  function int unsigned window_start(sit_symbol previous, sit_desc next);
    return previous.t_last() + previous.desc.cadence_c - next.latency_d;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Commit of the shadow registers as they stand
  task commit_in(int unsigned setup, int apply_idx, bit new_channel);
    bit slverr;
    wait_before(setup);
    env.apb.write(REG_COMMIT, (apply_idx & 'hFFFF) | (int'(new_channel) << 16), slverr);
    if (commit_setup != setup)
      env.sb.fail($sformatf("commit set up in cycle %0d, planned for %0d", commit_setup, setup));
  endtask

  task offer_in(sit_desc desc, int unsigned cycle, bit detected, output sit_symbol sym);
    wait_before(cycle);
    if (env.src.busy())
      env.sb.fail($sformatf("input still busy when the start for cycle %0d is queued", cycle));
    sym = env.symbol(desc, 0.0, 0, detected);
    sym.expect_valid = detected;
  endtask

  // Symbol 0 of the first descriptor on identity channels
  task first_symbol(sit_desc desc, int matrices_count, output sit_symbol sym);
    sit_matrix matrices[$];
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(matrices_count, 0, matrices);
    env.upload(matrices);
    env.use_channel(matrices);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    sym.expect_valid = 1'b1;
    env.wait_started(sym);
    env.wait_source_idle();
  endtask

  task wait_bank_state(int bank, int state);
    int value;
    for (int tries = 0; tries < 400; tries++) begin
      env.read(REG_BANK, value);
      if (((value >> (4 * bank)) & 7) == state) return;
      env.cycles(16);
    end
    env.sb.fail($sformatf("bank %0d never reached state %0d, BANK reads 0x%03h", bank, state, value));
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  task expect_admitted(sit_symbol sym, int unsigned cycle);
    env.wait_started(sym, 4000);
    if (!sym.started) return;
    if (sym.t0 != cycle)
      env.sb.fail($sformatf(
                  "symbol %0d admitted in cycle %0d, expected %0d", sym.sym_idx, sym.t0, cycle));
    else $display("symbol %0d admitted in cycle %0d as expected", sym.sym_idx, cycle);
  endtask

  // Held cycles of one start, seen at the port and counted in HOLD
  task expect_held(sit_symbol sym, int expected, int hold_before);
    int seen = holds.exists(sym.sym_idx) ? holds[sym.sym_idx] : 0;
    if (seen != expected)
      env.sb.fail($sformatf(
                  "start of symbol %0d held %0d cycles, expected %0d", sym.sym_idx, seen, expected));
    expect_counter(CNT_HOLD_IDX, hold_before + expected);
  endtask

  task read_counter(int index, output int value);
    env.read(REG_COUNTER_0 + 4 * index, value);
  endtask

  task expect_commit(int unsigned setup, int done_after, bit slverr, int code);
    int value;
    if (commit_setup != setup)
      env.sb.fail($sformatf("last commit set up in cycle %0d, expected %0d", commit_setup, setup));
    if (commit_done != setup + done_after || commit_slverr != slverr)
      env.sb.fail($sformatf(
                  "commit set up in cycle %0d completed in s + %0d with PSLVERR %0d, expected s + %0d with PSLVERR %0d",
                  setup,
                  int'(commit_done - setup),
                  commit_slverr,
                  done_after,
                  slverr
                  ));
    env.read(REG_COMMIT_STATUS, value);
    if ((value & 'hF) != code)
      env.sb.fail($sformatf("COMMIT_STATUS reads %0d, expected %0d", value & 'hF, code));
    else
      $display("commit set up in cycle %0d: done in s + %0d, PSLVERR %0d, code %0d", setup,
               int'(commit_done - setup), commit_slverr, code);
  endtask

  task expect_field(int addr, string name, int lsb, int width, int expected);
    int value;
    int field;
    env.read(addr, value);
    field = (value >> lsb) & ((1 << width) - 1);
    if (field != expected)
      env.sb.fail($sformatf("%s reads %0d, expected %0d", name, field, expected));
  endtask

  task expect_status(bit pending, int slot);
    expect_field(REG_STATUS, "STATUS.PENDING", 0, 1, pending);
    expect_field(REG_STATUS, "STATUS.APPLIED", 1, 1, 1);
    expect_field(REG_STATUS, "STATUS.SLOT", 2, 1, slot);
  endtask

  // Every beat of the symbol at T0 + D + nC of its expected descriptor, N
  // of them, tlast on the last
  function void expect_beats(sit_symbol sym);
    int count = 0;
    int n_vec = int'(sym.desc.n_vec);
    bit wrong = 1'b0;
    foreach (shown[i]) begin
      sit_shown_beat beat = shown[i];
      int unsigned   due;
      if (beat.sym != sym.sym_idx) continue;
      due = sym.t0 + sym.desc.latency_d + count * sym.desc.cadence_c;
      if (beat.erased && sym.expect_valid) begin
        wrong = 1'b1;
        env.sb.fail($sformatf("symbol %0d beat %0d erased", sym.sym_idx, count));
      end
      if (beat.vec != count || beat.cycle != due || beat.last != (count == n_vec - 1)) begin
        wrong = 1'b1;
        env.sb.fail($sformatf(
                    "symbol %0d beat %0d: vector %0d at T0 + %0d, tlast %0d; expected vector %0d at T0 + %0d, tlast %0d",
                    sym.sym_idx,
                    count,
                    beat.vec,
                    int'(beat.cycle - sym.t0),
                    beat.last,
                    count,
                    int'(due - sym.t0),
                    count == n_vec - 1
                    ));
      end
      count++;
    end
    if (count != n_vec)
      env.sb.fail($sformatf(
                  "symbol %0d: %0d beats shown, expected N = %0d", sym.sym_idx, count, n_vec));
    else if (!wrong)
      $display("symbol %0d: %0d beats from T0 + %0d every %0d cycles as expected", sym.sym_idx,
               count, sym.desc.latency_d, sym.desc.cadence_c);
  endfunction
endclass

// ============================================================================
// Commit for the next symbol while its start waits
// ============================================================================

class test_commit_hold_user extends test_commit_hold;
  bit swap;

  function new(sit_env test_env, bit new_channel);
    super.new(test_env);
    swap = new_channel;
  endfunction

  task body();
    sit_desc     first = plain(1, 1, MOD_QPSK, 400, 8, 4);
    sit_desc     second = first.copy();
    sit_matrix   negated[$];
    sit_symbol   sym0;
    sit_symbol   sym1;
    int unsigned setup;
    int unsigned offered;
    int unsigned admit;
    int          hold_before;

    second.latency_d = 500;
    second.n_vec     = 2;
    start_watch();
    first_symbol(first, 8, sym0);

    // Negated identity, so that a symbol detected on the old bank has every
    // hard decision inverted
    if (swap) begin
      for (int sc = 0; sc < 8; sc++) begin
        sit_matrix matrix = new();
        matrix.subcarrier = sc;
        matrix.set_identity(-4096);
        negated.push_back(matrix);
      end
      env.upload(negated);
      env.use_channel(negated);
      env.wait_source_idle();
      wait_bank_state(1, BANK_LOADED);
    end

    // Commit with its setup in s and the start offered from s + 10
    read_counter(CNT_HOLD_IDX, hold_before);
    env.program_shadow(second);
    now(setup);
    setup += 4;
    offered = setup + 10;
    fork
      commit_in(setup, 1, swap);
      offer_in(second, offered, 1'b1, sym1);
    join
    admit = later(setup + PENDING_SEEN + STABLE_CYCLES, later(offered, window_start(sym0, second)));

    expect_admitted(sym1, admit);
    expect_held(sym1, int'(admit - offered), hold_before);
    expect_commit(setup, APB_DONE_COMMIT, 1'b0, COMMIT_OK);
    expect_status(1'b0, 1);
    expect_field(REG_SYMBOL, "SYMBOL", 0, 16, 2);
    expect_field(REG_BANK, "BANK.ACTIVE", 8, 1, swap ? 1 : 0);

    env.drain();
    expect_beats(sym0);
    expect_beats(sym1);
  endtask
endclass

// ============================================================================
// First descriptor after reset
// ============================================================================

// No channel is uploaded before symbol 0, because an upload takes its shape
// from an accepted commit. Its vectors are erased, and only their slots are
// checked. Symbol 1 is detected on a channel uploaded afterwards.
class test_commit_hold_first extends test_commit_hold;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc     desc = plain(1, 1, MOD_QPSK, 400, 8, 4);
    sit_symbol   sym0;
    sit_symbol   sym1;
    int unsigned setup;
    int unsigned offered;
    int unsigned admit;
    int          hold_before;

    start_watch();
    read_counter(CNT_HOLD_IDX, hold_before);
    env.program_shadow(desc);
    now(setup);
    setup += 4;
    offered = setup + 20;
    fork
      commit_in(setup, 0, 1'b1);
      offer_in(desc, offered, 1'b0, sym0);
    join
    env.upload_streams = int'(desc.n_streams);
    admit = later(setup + PENDING_SEEN + STABLE_CYCLES, offered);

    expect_admitted(sym0, admit);
    expect_held(sym0, int'(admit - offered), hold_before);
    expect_commit(setup, APB_DONE_COMMIT, 1'b0, COMMIT_OK);
    expect_counter(CNT_FRAMING_IDX, 0);
    expect_counter(CNT_SYMBOLS_IDX, 1);
    expect_status(1'b0, 0);

    switch_channel(desc, 0, 1);
    sym1 = env.symbol(desc, 0.0, 0, 1'b1);
    sym1.expect_valid = 1'b1;
    env.drain();
    expect_beats(sym0);
    expect_beats(sym1);
    expect_counter(CNT_FRAMING_IDX, 0);
  endtask
endclass

// ============================================================================
// Commit for the symbol after next
// ============================================================================

class test_commit_hold_ahead extends test_commit_hold;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc     first = plain(1, 1, MOD_QPSK, 400, 8, 4);
    sit_desc     second = first.copy();
    sit_symbol   sym0;
    sit_symbol   sym1;
    sit_symbol   sym2;
    int unsigned setup;
    int unsigned admit;
    int          hold_before;

    second.latency_d = 500;
    second.n_vec     = 2;
    start_watch();
    first_symbol(first, 4, sym0);

    // APPLY = SYMBOL + 1, start of symbol 1 in the derivation
    read_counter(CNT_HOLD_IDX, hold_before);
    env.program_shadow(second);
    now(setup);
    setup = later(setup + 4, sym0.t_last() + 1);
    fork
      commit_in(setup, 2, 1'b0);
      offer_in(first, setup + 10, 1'b1, sym1);
    join
    admit = later(setup + 10, window_start(sym0, first));
    expect_admitted(sym1, admit);
    expect_held(sym1, int'(admit - (setup + 10)), hold_before);
    expect_commit(setup, APB_DONE_COMMIT, 1'b0, COMMIT_OK);
    expect_status(1'b1, 0);

    // Symbol 2 takes the new descriptor
    read_counter(CNT_HOLD_IDX, hold_before);
    offer_in(second, setup + 120, 1'b1, sym2);
    admit = later(setup + 120, window_start(sym1, second));
    expect_admitted(sym2, admit);
    expect_held(sym2, int'(admit - (setup + 120)), hold_before);
    expect_status(1'b0, 1);

    env.drain();
    expect_beats(sym0);
    expect_beats(sym1);
    expect_beats(sym2);
  endtask
endclass

// ============================================================================
// Start in the setup or check cycle of a commit for that symbol
// ============================================================================

// The start transfers in s + offset, and the commit of APPLY = SYMBOL then
// fails with code 9 in its first check (offset 0) or its second (offset 1).
class test_commit_hold_race extends test_commit_hold;
  int offset;

  function new(sit_env test_env, int start_offset);
    super.new(test_env);
    offset = start_offset;
  endfunction

  task body();
    sit_desc     first = plain(1, 1, MOD_QPSK, 400, 8, 4);
    sit_desc     second = first.copy();
    sit_symbol   sym0;
    sit_symbol   sym1;
    sit_symbol   sym2;
    int unsigned setup;
    int          hold_before;

    second.latency_d = 500;
    second.n_vec     = 2;
    start_watch();
    first_symbol(first, 4, sym0);

    read_counter(CNT_HOLD_IDX, hold_before);
    env.program_shadow(second);
    now(setup);
    setup = later(setup + 4, sym0.t_last() + 1);
    fork
      commit_in(setup, 1, 1'b0);
      offer_in(first, setup + offset, 1'b1, sym1);
    join
    expect_admitted(sym1, setup + offset);
    expect_held(sym1, 0, hold_before);
    expect_commit(setup, (offset == 0) ? APB_DONE_FAIL : DONE_APPLY_CHECK, 1'b1,
                  COMMIT_APPLY);
    expect_field(REG_STATUS, "STATUS.PENDING", 0, 1, 0);
    expect_field(REG_IRQ_STATUS, "IRQ_STATUS.COMMIT_ERROR", IRQ_COMMIT_ERROR, 1, 1);
    expect_field(REG_SYMBOL, "SYMBOL", 0, 16, 2);

    // The refused descriptor committed again for the next symbol
    env.commit_ok(second, 2, 1'b0);
    sym2 = env.symbol(second, 0.0, 0, 1'b1);
    sym2.expect_valid = 1'b1;
    env.drain();
    expect_beats(sym0);
    expect_beats(sym1);
    expect_beats(sym2);
  endtask
endclass

// ============================================================================
// Start behind a commit that fails its first check
// ============================================================================

// The refused commit is busy in s + 1 alone, so a start offered from s + 2
// is held for one cycle and then takes the descriptor applied before.
class test_commit_hold_refused extends test_commit_hold;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc     first = plain(1, 1, MOD_QPSK, 400, 8, 4);
    sit_desc     second = first.copy();
    sit_desc     refused = first.copy();
    sit_symbol   sym0;
    sit_symbol   sym1;
    sit_symbol   sym2;
    int unsigned setup;
    int          hold_before;

    second.latency_d  = 500;
    second.n_vec      = 2;
    refused.latency_d = 159;
    start_watch();
    first_symbol(first, 4, sym0);

    read_counter(CNT_HOLD_IDX, hold_before);
    env.program_shadow(refused);
    now(setup);
    setup = later(setup + 4, sym0.t_last() + 1);
    fork
      commit_in(setup, 1, 1'b0);
      offer_in(first, setup + 2, 1'b1, sym1);
    join
    expect_admitted(sym1, setup + 3);
    expect_held(sym1, 1, hold_before);
    expect_commit(setup, APB_DONE_FAIL, 1'b1, COMMIT_TIMING);
    expect_status(1'b0, 0);
    expect_field(REG_SYMBOL, "SYMBOL", 0, 16, 2);

    env.commit_ok(second, 2, 1'b0);
    sym2 = env.symbol(second, 0.0, 0, 1'b1);
    sym2.expect_valid = 1'b1;
    env.drain();
    expect_beats(sym0);
    expect_beats(sym1);
    expect_beats(sym2);
  endtask
endclass

// ============================================================================
// Test list
// ============================================================================

function automatic sit_test sit_make_commit_hold_test(string name, sit_env env);
  case (name)
    "commit_hold_user": begin
      test_commit_hold_user t = new(env, 1'b0);
      return t;
    end
    "commit_hold_user_swap": begin
      test_commit_hold_user t = new(env, 1'b1);
      return t;
    end
    "commit_hold_first": return sit_test_maker#(test_commit_hold_first)::make(env);
    "commit_hold_ahead": return sit_test_maker#(test_commit_hold_ahead)::make(env);
    "commit_hold_setup_cycle": begin
      test_commit_hold_race t = new(env, 0);
      return t;
    end
    "commit_hold_check_cycle": begin
      test_commit_hold_race t = new(env, 1);
      return t;
    end
    "commit_hold_refused": return sit_test_maker#(test_commit_hold_refused)::make(env);
    default: return null;
  endcase
endfunction
