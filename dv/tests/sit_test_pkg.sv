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

  // ==========================================================================
  // Test list
  // ==========================================================================

  function automatic sit_test sit_make_test(string name, sit_env env);
    case (name)
      "identity_hard": begin
        test_identity_hard t = new(env);
        return t;
      end
      "random_basic": begin
        test_random t = new(env, 6, 2, 0);
        return t;
      end
      "random_modes": begin
        test_random t = new(env, 10, 2, 1);
        return t;
      end
      "random_gaps": begin
        test_random t = new(env, 6, 2, 2);
        return t;
      end
      "random_init": begin
        test_random t = new(env, 4, 2, 0);
        return t;
      end
      "timing": begin
        test_random t = new(env, 12, 3, 0);
        return t;
      end
      "backpressure": begin
        test_backpressure t = new(env);
        return t;
      end
      "stream_counts": begin
        test_stream_counts t = new(env);
        return t;
      end
      "mixed_bpsk_4096": begin
        test_mixed t = new(env);
        return t;
      end
      "channel_swap": begin
        test_channel_swap t = new(env);
        return t;
      end
      "reset_mid": begin
        test_reset_mid t = new(env);
        return t;
      end
      "first_cycle": begin
        test_first_cycle t = new(env);
        return t;
      end
      "long_idle": begin
        test_long_idle t = new(env);
        return t;
      end
      "err_data_order": begin
        test_err_data_order t = new(env);
        return t;
      end
      "err_index_skip": begin
        test_err_index_skip t = new(env);
        return t;
      end
      "err_index_range": begin
        test_err_index_range t = new(env);
        return t;
      end
      "err_chan_column": begin
        test_err_chan_column t = new(env);
        return t;
      end
      "err_chan_outside": begin
        test_err_chan_outside t = new(env);
        return t;
      end
      "err_bank_busy": begin
        test_err_bank_busy t = new(env);
        return t;
      end
      "err_chan_not_ready": begin
        test_err_chan_not_ready t = new(env);
        return t;
      end
      "err_admit_hold": begin
        test_err_admit_hold t = new(env);
        return t;
      end
      "err_late_vector": begin
        test_err_late_vector t = new(env);
        return t;
      end
      "err_late_dispatch": begin
        test_err_late_dispatch t = new(env);
        return t;
      end
      "err_sc_invalid": begin
        test_err_sc_invalid t = new(env);
        return t;
      end
      "err_budget": begin
        test_err_budget t = new(env);
        return t;
      end
      "err_deadline": begin
        test_err_deadline t = new(env);
        return t;
      end
      "err_no_leaf": begin
        test_err_no_leaf t = new(env);
        return t;
      end
      "err_no_leaf_bound": begin
        test_err_no_leaf_bound t = new(env);
        return t;
      end
      "err_drop": begin
        test_err_drop t = new(env);
        return t;
      end
      "err_commit": begin
        test_err_commit t = new(env);
        return t;
      end
      "err_apb": begin
        test_err_apb t = new(env);
        return t;
      end
      "rev2_cap_stop": begin
        test_rev2_cap_stop t = new(env);
        return t;
      end
      "rev3_late_input": begin
        test_rev3_late_input t = new(env);
        return t;
      end
      "rev3_reset_skip": begin
        test_rev3_reset_skip t = new(env);
        return t;
      end
      "rev4_commit_ahead": begin
        test_rev4_commit_ahead t = new(env);
        return t;
      end
      "rev4_index_wrap": begin
        test_rev4_index_wrap t = new(env);
        return t;
      end
      "rev5_upload_apply": begin
        test_rev5_upload_apply t = new(env);
        return t;
      end
      "rev6_lower_d": begin
        test_rev6_lower_d t = new(env);
        return t;
      end
      "rev7_deadline_all": begin
        test_rev7_deadline_all t = new(env);
        return t;
      end
      "rev8_wait_valid": begin
        test_rev8_wait_valid t = new(env);
        return t;
      end
      "rev8_drop_shown": begin
        test_rev8_drop_shown t = new(env);
        return t;
      end
      "drop_two_symbols": begin
        test_drop_two_symbols t = new(env);
        return t;
      end
      "flip_no_upload": begin
        test_flip_no_upload t = new(env);
        return t;
      end
      "upload_bad_last": begin
        test_upload_bad_last t = new(env);
        return t;
      end
      "gen_file": begin
        test_gen_file t = new(env);
        return t;
      end
      "chan_written": begin
        test_chan_written t = new(env);
        return t;
      end
      "chan_written_replay": begin
        test_chan_written_replay t = new(env);
        return t;
      end
      "random_full": begin
        test_random t = new(env, 4, 2, 1, 128);
        return t;
      end
      "random_backpressure": begin
        test_random t = new(env, 6, 2, 1, 24, 70);
        return t;
      end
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
