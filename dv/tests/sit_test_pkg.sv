// ============================================================================
// sit_test_pkg.sv : Top-level tests, selected by name
// ============================================================================

package sit_test_pkg;
  timeunit 1ns; timeprecision 1ps;

  // Class members are set and read through handles, which the lint does not
  // follow, and the bench mixes int arithmetic with port widths on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off SIDEEFFECT */
  // Include files hold several classes each
  /* verilator lint_off DECLFILENAME */

  import sit_pkg::*;
  import sit_tb_pkg::*;


  // ==========================================================================
  // Base test
  // ==========================================================================

  virtual class sit_test;
    sit_env env;

    function new(sit_env test_env);
      env = test_env;
    endfunction

    pure virtual task body();

    task run();
      bring_up();
      body();
      dump_counters();
    endtask

    // Every counter read once at the end, compared with the model
    task dump_counters();
      string names[COUNTERS] = '{
          "framing",
          "bank",
          "chan_not_ready",
          "hold",
          "symbols",
          "vectors_in",
          "late_dispatch",
          "deadline",
          "budget",
          "no_leaf",
          "late_result",
          "missing",
          "drop",
          "vectors_out",
          "min_margin",
          "pool_exhausted"
      };
      string line = "counters:";
      int value;
      for (int i = 0; i < COUNTERS; i++) begin
        env.read(REG_COUNTER_0 + 4 * i, value);
        line = {line, $sformatf(" %s=%0d", names[i], value)};
      end
      $display("%s", line);
    endtask

    task bring_up();
      env.reset();
      env.program_labels();
    endtask

    function sit_desc plain(int streams, int antennas, int modulation, int d, int c, int vectors);
      sit_desc desc = new();
      desc.set_plain(streams, antennas, modulation, d, c, vectors);
      return desc;
    endfunction

    function sit_desc random_desc(int max_vec = 0);
      sit_desc desc = new();
      desc.max_vec = (max_vec == 0) ? env.cfg.NUM_SUBCARRIERS : max_vec;
      if (!desc.randomize()) env.sb.fail("descriptor randomization failed");
      return desc;
    endfunction

    // Counter read through the port; the scoreboard compares it with the
    // model, and the test with the count it caused. exact 0 means at least.
    task expect_counter(int index, int expected, bit exact = 1'b1);
      int value;
      env.read(REG_COUNTER_0 + 4 * index, value);
      if (exact ? (value != expected) : (value < expected))
        env.sb.fail($sformatf(
                    "counter %0d reads %0d, expected %s%0d",
                    index,
                    value,
                    exact ? "" : "at least ",
                    expected
                    ));
      else $display("counter %0d reads %0d", index, value);
    endtask

    // The upload takes the shape of the last accepted commit, so the
    // descriptor is committed before the channel is sent.
    task switch_channel(sit_desc desc, int kind, int apply_idx);
      sit_matrix matrices[$];
      env.commit_ok(desc, apply_idx, 1'b1);
      env.new_channel(int'(desc.n_vec), kind, matrices);
      env.upload(matrices);
      env.use_channel(matrices);
    endtask
  endclass

  // Test whose constructor takes the environment alone
  class sit_test_maker #(type T = sit_test);
    static function sit_test make(sit_env env);
      T t = new(env);
      return t;
    endfunction
  endclass

  `include "sit_tests_basic.svh"
  `include "sit_tests_errors.svh"
  `include "sit_tests_review.svh"
  `include "sit_tests_files.svh"
  `include "sit_tests_mutants.svh"
  `include "sit_tests_targets.svh"
  `include "sit_tests_coverage.svh"
  `include "sit_tests_budget.svh"
  `include "sit_tests_soft.svh"
  `include "sit_tests_eight.svh"
  `include "sit_tests_erasure_rate.svh"
  `include "sit_tests_replay.svh"
  `include "sit_tests_kbest.svh"
  `include "sit_tests_commit_hold.svh"
  `include "sit_tests_erasure_queue.svh"

  // ==========================================================================
  // Test list
  // ==========================================================================

  function automatic sit_test random_test(sit_env env, int segments, int symbols, int kind,
                                          int vectors = 16, int percent = 100);
    test_random t = new(env, segments, symbols, kind, vectors, percent);
    return t;
  endfunction

  function automatic sit_test sit_make_test(string name, sit_env env);
    case (name)
      "identity_hard": return sit_test_maker#(test_identity_hard)::make(env);
      "random_basic": return random_test(env, 6, 2, 0);
      "random_modes": return random_test(env, 10, 2, 1);
      "random_gaps": return random_test(env, 6, 2, 2);
      "random_init": return random_test(env, 4, 2, 0);
      "timing": return random_test(env, 12, 3, 0);
      "backpressure": return sit_test_maker#(test_backpressure)::make(env);
      "stream_counts": return sit_test_maker#(test_stream_counts)::make(env);
      "mixed_bpsk_4096": return sit_test_maker#(test_mixed)::make(env);
      "channel_swap": return sit_test_maker#(test_channel_swap)::make(env);
      "reset_mid": return sit_test_maker#(test_reset_mid)::make(env);
      "first_cycle": return sit_test_maker#(test_first_cycle)::make(env);
      "long_idle": return sit_test_maker#(test_long_idle)::make(env);
      "err_data_order": return sit_test_maker#(test_err_data_order)::make(env);
      "err_index_skip": return sit_test_maker#(test_err_index_skip)::make(env);
      "err_index_range": return sit_test_maker#(test_err_index_range)::make(env);
      "err_chan_column": return sit_test_maker#(test_err_chan_column)::make(env);
      "err_chan_outside": return sit_test_maker#(test_err_chan_outside)::make(env);
      "err_bank_busy": return sit_test_maker#(test_err_bank_busy)::make(env);
      "err_chan_not_ready": return sit_test_maker#(test_err_chan_not_ready)::make(env);
      "err_admit_hold": return sit_test_maker#(test_err_admit_hold)::make(env);
      "err_late_vector": return sit_test_maker#(test_err_late_vector)::make(env);
      "err_late_dispatch": return sit_test_maker#(test_err_late_dispatch)::make(env);
      "err_sc_invalid": return sit_test_maker#(test_err_sc_invalid)::make(env);
      "err_budget": return sit_test_maker#(test_err_budget)::make(env);
      "err_deadline": return sit_test_maker#(test_err_deadline)::make(env);
      "err_no_leaf": return sit_test_maker#(test_err_no_leaf)::make(env);
      "err_no_leaf_bound": return sit_test_maker#(test_err_no_leaf_bound)::make(env);
      "err_drop": return sit_test_maker#(test_err_drop)::make(env);
      "err_commit": return sit_test_maker#(test_err_commit)::make(env);
      "err_apb": return sit_test_maker#(test_err_apb)::make(env);
      "rev2_cap_stop": return sit_test_maker#(test_rev2_cap_stop)::make(env);
      "rev3_late_input": return sit_test_maker#(test_rev3_late_input)::make(env);
      "rev3_reset_skip": return sit_test_maker#(test_rev3_reset_skip)::make(env);
      "rev4_commit_ahead": return sit_test_maker#(test_rev4_commit_ahead)::make(env);
      "rev4_index_wrap": return sit_test_maker#(test_rev4_index_wrap)::make(env);
      "rev5_upload_apply": return sit_test_maker#(test_rev5_upload_apply)::make(env);
      "rev6_lower_d": return sit_test_maker#(test_rev6_lower_d)::make(env);
      "rev7_deadline_all": return sit_test_maker#(test_rev7_deadline_all)::make(env);
      "rev8_wait_valid": return sit_test_maker#(test_rev8_wait_valid)::make(env);
      "rev8_drop_shown": return sit_test_maker#(test_rev8_drop_shown)::make(env);
      "drop_two_symbols": return sit_test_maker#(test_drop_two_symbols)::make(env);
      "flip_no_upload": return sit_test_maker#(test_flip_no_upload)::make(env);
      "upload_bad_last": return sit_test_maker#(test_upload_bad_last)::make(env);
      "gen_file": return sit_test_maker#(test_gen_file)::make(env);
      "chan_written": return sit_test_maker#(test_chan_written)::make(env);
      "chan_written_replay": return sit_test_maker#(test_chan_written_replay)::make(env);
      "random_full": return random_test(env, 4, 2, 1, 128);
      "random_backpressure": return random_test(env, 6, 2, 1, 24, 70);
      "accuracy_qam16_4x4": begin
        test_accuracy t = new(env, name, 99.9);
        return t;
      end
      "throughput_qam4096_4x4": begin
        test_throughput t = new(env, name, 4, MOD_QAM4096, 600, 6, 6400, 0, 40.0);
        return t;
      end
      "cov_counter_clear", "cov_noisy", "cov_degenerate", "cov_upload_drained",
          "cov_refused_shape":
      return sit_make_coverage_test(name, env);
      "pool_consecutive", "rev9_pool_skip", "rev2_pool_stop_all", "pool_first_leaf_soft",
          "pool_with_cap", "pool_commit_check", "rev19_discarded_matrix", "graceful_qam64_4x4",
          "graceful_target_qam64_4x4", "pool_yield":
      return sit_make_budget_test(name, env);
      "graceful_replay_qam64_4x4": return sit_make_replay_test(name, env);
      "soft_random", "soft_mixed", "soft_ties", "soft_near_singular", "soft_early_drop",
          "soft_early_keep", "soft_first_leaf", "soft_round_zero":
      return sit_make_soft_test(name, env);
      "accuracy_qam16_4x4_soft": begin
        test_accuracy t = new(env, name, 99.9, 99.0);
        return t;
      end
      "throughput_qam4096_4x4_soft": begin
        test_throughput t = new(env, name, 4, MOD_QAM4096, 600, 6, 6400, 0, 40.0, 1'b1);
        return t;
      end
      "eight_identity_hard", "eight_qam64_throughput", "eight_qpsk_accuracy", "eight_mixed_mod",
          "eight_near_singular", "eight_ties", "eight_mode_switch", "eight_shape_mismatch",
          "eight_commit_errors", "eight_framing_errors", "eight_pool_reserve", "eight_reset_mid",
          "eight_ber_qam64", "regs_eight_map", "eight_noise_refused":
      return sit_make_eight_test(name, env);
      "erasure_rate_c4", "erasure_rate_c5", "erasure_rate_c6", "erasure_rate_late":
      return sit_make_erasure_test(name, env);
      "kbest_qam64_8x8", "kbest_qam4096_4x4", "kbest_equiv_depth_first", "kbest_k_values",
          "kbest_k_change", "kbest_mixed", "kbest_near_singular", "kbest_ties", "kbest_mode_change",
          "kbest_two_modes", "kbest_bank_swap", "kbest_commit_errors", "kbest_late", "kbest_shape",
          "kbest_reset_mid", "kbest_ber_qam64_8x8", "random_kbest":
      return sit_make_kbest_test(name, env);
      "commit_hold_user", "commit_hold_user_swap", "commit_hold_first", "commit_hold_ahead",
          "commit_hold_setup_cycle", "commit_hold_check_cycle", "commit_hold_refused":
      return sit_make_commit_hold_test(name, env);
      "erasure_queue_channel", "erasure_queue_late", "erasure_queue_shape",
          "erasure_queue_congested", "erasure_queue_run", "erasure_queue_prompt":
      return sit_make_erasure_queue_test(name, env);
      default: return sit_make_mutant_test(name, env);
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on SIDEEFFECT */
  /* verilator lint_on DECLFILENAME */

endpackage
