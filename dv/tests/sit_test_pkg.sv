// ============================================================================
// sit_test_pkg.sv : Top-level tests, selected by name
// ============================================================================

package sit_test_pkg;
  timeunit 1ns; timeprecision 1ps;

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
      default: return null;
    endcase
  endfunction

endpackage
