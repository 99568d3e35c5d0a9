// ============================================================================
// sit_tests_replay.svh : Model-only graceful run replayed on the block
// ============================================================================

// ============================================================================
// Graceful limits: the model-only runner's stimulus on the block
// ============================================================================

// The trace in +REPLAY_FILE is written by the model-only graceful runner:
// its APB accesses with their setup cycles, every input beat with the cycle
// it was first offered and the cycle it transferred, and every output beat
// with the cycle it was first shown. After a second reset the test repeats
// the accesses and offers the beats in the runner's cycles, and requires
// every access, transfer and output beat in the runner's cycle. The offset
// must be zero, because the engines' slot phase follows the cycle count
// from reset. The scoreboard also compares every beat with the model as in
// every other test.
class test_graceful_replay extends sit_test;
  string       target_name;

  // Trace, in file order
  string       apb_kind       [$];
  int unsigned apb_cycle      [$];
  int          apb_addr       [$];
  int          apb_data       [$];
  int          apb_error      [$];
  int          apb_before     [$];
  int unsigned in_offer       [$];
  int unsigned in_accept      [$];
  bit [ 15:0]  in_user        [$];
  bit [255:0]  in_data        [$];
  int          in_sigma2      [$];
  int unsigned out_show       [$];
  bit [ 31:0]  out_user       [$];
  bit          out_last       [$];
  bit [383:0]  out_data       [$];

  // Block, counted by the watcher
  bit          aligned;
  int          offset;
  int          in_seen;
  int          out_seen;
  int          in_mismatches;
  int          out_mismatches;
  int          apb_seen;
  int          apb_mismatches;
  bit          replayed;
  bit          offering;

  function new(sit_env test_env, string name);
    super.new(test_env);
    target_name = name;
  endfunction

  // The first ten differences of each stream are reported in full
  function void in_mismatch(string message);
    in_mismatches++;
    if (in_mismatches <= 10) env.sb.fail(message);
  endfunction

  function void apb_mismatch(string message);
    apb_mismatches++;
    if (apb_mismatches <= 10) env.sb.fail(message);
  endfunction

  function void out_mismatch(string message);
    out_mismatches++;
    if (out_mismatches <= 10) env.sb.fail(message);
  endfunction

  // Returns 0 when the file cannot be read or holds a line of no known form
  function bit load(string path);
    int          fd;
    string       line;
    string       kind;
    int unsigned cycle;
    int unsigned accept;
    int          addr;
    int          data;
    int          error;
    int          last;
    bit [ 31:0]  user;
    bit [383:0]  wide;
    int          sigma2 = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      env.sb.fail($sformatf("cannot read the replay trace %s", path));
      return 0;
    end
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "write %d %h %h %d", cycle, addr, data, error) == 4) begin
        apb_kind.push_back("write");
        apb_error.push_back(error);
      end else if ($sscanf(line, "read %d %h %h", cycle, addr, data) == 3) begin
        apb_kind.push_back("read");
        apb_error.push_back(0);
      end else if ($sscanf(line, "in %d %d %h %h", cycle, accept, user, wide) == 4) begin
        in_offer.push_back(cycle);
        in_accept.push_back(accept);
        in_user.push_back(user[15:0]);
        in_data.push_back(wide[255:0]);
        in_sigma2.push_back(sigma2);
        continue;
      end else if ($sscanf(line, "out %d %h %d %h", cycle, user, last, wide) == 4) begin
        out_show.push_back(cycle);
        out_user.push_back(user);
        out_last.push_back(last != 0);
        out_data.push_back(wide);
        continue;
      end else begin
        env.sb.fail($sformatf("replay trace line not understood: %s", line));
        $fclose(fd);
        return 0;
      end
      apb_cycle.push_back(cycle);
      apb_addr.push_back(addr);
      apb_data.push_back(data);
      apb_before.push_back(in_offer.size());
      if (apb_kind[$] == "write" && addr == REG_SIGMA2_0) sigma2 = data;
    end
    $fclose(fd);
    if (in_offer.size() == 0 || out_show.size() == 0) begin
      env.sb.fail($sformatf("replay trace %s holds no input or no output beat", path));
      return 0;
    end
    return 1;
  endfunction

  task apb_op(int i);
    bit slverr;
    int value;
    if (apb_kind[i] == "write") begin
      env.apb.write(apb_addr[i], apb_data[i], slverr);
      if (int'(slverr) != apb_error[i])
        env.sb.fail($sformatf(
                    "APB write 0x%03h pslverr %0d, runner %0d", apb_addr[i], slverr, apb_error[i]));
    end else begin
      env.apb.read(apb_addr[i], value, slverr);
      if (value != apb_data[i])
        env.sb.fail($sformatf(
                    "APB read 0x%03h data 0x%08h, runner 0x%08h", apb_addr[i], value, apb_data[i]));
    end
  endtask

  // Transfers and output beats against the trace, in order
  task watch();
    bit showing = 1'b0;
    forever begin
      @(posedge env.ctl.clk);
      if (!env.ctl.live()) continue;

      // The counter reads after the body are not part of the trace
      if (env.apb_vif.psel && !env.apb_vif.penable && !replayed) begin
        if (apb_seen >= apb_cycle.size() || int'(env.ctl.cycle) != int'(apb_cycle[apb_seen]) ||
            int'(env.apb_vif.paddr) != apb_addr[apb_seen])
          apb_mismatch($sformatf(
                       "APB access %0d to 0x%03h set up in cycle %0d, runner cycle %0d",
                       apb_seen, env.apb_vif.paddr, env.ctl.cycle,
                       (apb_seen < apb_cycle.size()) ? apb_cycle[apb_seen] : 0));
        apb_seen++;
      end

      if (env.in_vif.tvalid && !offering && !aligned && in_seen == 0) begin
        offset  = int'(env.ctl.cycle) - int'(in_offer[0]);
        aligned = 1'b1;
      end
      offering = env.in_vif.tvalid && !env.in_vif.tready;
      if (env.in_vif.tvalid && env.in_vif.tready) begin
        if (in_seen >= in_offer.size()) begin
          in_mismatch($sformatf(
                   "input beat %0d transferred in cycle %0d, the runner has %0d",
                   in_seen, env.ctl.cycle, in_offer.size()));
        end else if (int'(env.ctl.cycle) != int'(in_accept[in_seen]) + offset ||
                     env.in_vif.tuser != in_user[in_seen]) begin
          in_mismatch($sformatf(
                   "input beat %0d (tuser 0x%04h) transferred in cycle %0d, runner cycle %0d + %0d",
                   in_seen, env.in_vif.tuser, env.ctl.cycle, in_accept[in_seen], offset));
        end
        in_seen++;
      end

      if (env.out_vif.tvalid && !showing) begin
        if (out_seen >= out_show.size()) begin
          out_mismatch($sformatf(
                   "output beat %0d shown in cycle %0d, the runner has %0d",
                   out_seen, env.ctl.cycle, out_show.size()));
        end else if (int'(env.ctl.cycle) != int'(out_show[out_seen]) + offset ||
                     env.out_vif.tuser != out_user[out_seen] ||
                     env.out_vif.tlast != out_last[out_seen] ||
                     env.out_vif.tdata != out_data[out_seen]) begin
          out_mismatch($sformatf(
                   "output beat %0d (tuser 0x%08h) shown in cycle %0d, runner 0x%08h in cycle %0d + %0d%s",
                   out_seen, env.out_vif.tuser, env.ctl.cycle, out_user[out_seen],
                   out_show[out_seen], offset,
                   (env.out_vif.tdata != out_data[out_seen]) ? ", LLRs differ" : ""));
        end
        out_seen++;
      end
      showing = env.out_vif.tvalid && !env.out_vif.tready;
    end
  endtask

  task body();
    string     path;
    int        first_late;
    sit_desc   base = plain(4, 4, MOD_QAM64, 2000, 6, int'(env.cfg.NUM_SUBCARRIERS));
    sit_symbol sym;

    if (!$value$plusargs("REPLAY_FILE=%s", path)) begin
      env.sb.fail("no +REPLAY_FILE given");
      return;
    end
    if (env.cfg.NUM_SUBCARRIERS != 1024) begin
      env.sb.fail("the runner's trace needs the full configuration");
      return;
    end
    if (!load(path)) return;
    env.sb.max_errors = 1 << 30;
    base.soft_en   = 1'b1;
    base.llr_scale = 2048;
    base.llr_clip  = 127;

    // The runner's cycle 0 is the first cycle after its reset
    env.reset();
    fork
      watch();
    join_none

    // Accesses ahead of the first beat, each in its cycle
    first_late = apb_kind.size();
    foreach (apb_kind[i]) begin
      if (apb_before[i] != 0) begin
        first_late = i;
        break;
      end
      while (int'(env.ctl.cycle) + 1 < int'(apb_cycle[i])) @(posedge env.ctl.clk);
      apb_op(i);
    end
    @(posedge env.ctl.clk);

    // Each beat is offered as long after the last transfer as in the trace
    foreach (in_offer[k]) begin
      sit_beat beat = new();
      beat.tdata = in_data[k];
      beat.tuser = in_user[k];
      if (k == 0) beat.gap = (int'(in_offer[0]) > int'(env.ctl.cycle)) ?
          in_offer[0] - env.ctl.cycle - 1 : 0;
      else beat.gap = in_offer[k] - in_accept[k-1] - 1;
      if (beat.is_sos()) begin
        sit_desc desc = base.copy();
        foreach (desc.sigma2[s]) desc.sigma2[s] = in_sigma2[k];
        sym = new(env.next_sym, desc);
        env.next_sym = (env.next_sym + 1) & 'hFFFF;
        env.sb.add_symbol(sym);
        beat.symbol = sym;
        beat.vec_idx = 0;
      end else if (!beat.is_channel()) begin
        beat.symbol  = sym;
        beat.vec_idx = beat.index();
      end
      env.src.push(beat);
    end

    // Later accesses at the runner's cycles, beside the stream
    while (!aligned) @(posedge env.ctl.clk);
    for (int i = first_late; i < apb_kind.size(); i++) begin
      while (int'(env.ctl.cycle) + 1 < int'(apb_cycle[i])) @(posedge env.ctl.clk);
      apb_op(i);
    end
    env.wait_source_idle();
    env.drain();
    replayed = 1'b1;

    if (offset != 0) env.sb.fail($sformatf("first beat offered %0d cycles off the runner", offset));
    if (apb_seen != apb_cycle.size())
      env.sb.fail($sformatf("%0d of %0d APB accesses made", apb_seen, apb_cycle.size()));
    if (in_seen != in_offer.size())
      env.sb.fail($sformatf("%0d of %0d input beats transferred", in_seen, in_offer.size()));
    if (out_seen != out_show.size())
      env.sb.fail($sformatf("%0d of %0d output beats shown", out_seen, out_show.size()));
    $display(
        "graceful replay (make test, %s): %0d APB accesses, %0d off the runner's cycle; %0d input beats, %0d transferred off the runner's cycle; %0d output beats, %0d unlike the runner's in cycle, TUSER, TLAST or LLRs; offset %0d cycles",
        target_name, apb_seen, apb_mismatches, in_seen, in_mismatches, out_seen, out_mismatches,
        offset);
    if (apb_mismatches != 0 || in_mismatches != 0 || out_mismatches != 0)
      env.sb.fail($sformatf(
                  "%0d APB accesses, %0d input and %0d output beats differ from the model-only runner",
                  apb_mismatches, in_mismatches, out_mismatches));
  endtask
endclass

// ============================================================================
// Test names
// ============================================================================

function automatic sit_test sit_make_replay_test(string name, sit_env env);
  case (name)
    "graceful_replay_qam64_4x4": begin
      test_graceful_replay t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
