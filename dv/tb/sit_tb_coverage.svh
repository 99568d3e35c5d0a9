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
    cp_streams: coverpoint streams {bins count[] = {[1 : 4]};}
    cp_antennas: coverpoint antennas {bins count[] = {[1 : 8]};}
    cp_modulation: coverpoint modulation {bins code[] = {[0 : 6]};}
    cp_policy: coverpoint policy {bins policy[] = {[0 : 2]};}
    cp_soft: coverpoint soft_mode;
    cp_mmse: coverpoint mmse;
    x_shape: cross cp_streams, cp_modulation;
  endgroup

  function new();
    cg_beat   = new();
    cg_symbol = new();
  endfunction

  function void sample_beat(bit [31:0] tuser, bit tlast, bit was_waiting);
    erasure = tuser[26];
    missing = tuser[27];
    early_stop = tuser[28];
    prev_dropped = tuser[29];
    last = tlast;
    waited = was_waiting;
    cg_beat.sample();
  endfunction

  // One sample per used stream of a detected symbol
  function void sample_symbol(sit_desc desc);
    streams = desc.n_streams;
    antennas = desc.n_antennas;
    policy = desc.budget_policy;
    soft_mode = desc.soft_en;
    mmse = desc.mmse_en;
    for (int k = 0; k < int'(desc.n_streams) && k < 4; k++) begin
      modulation = desc.modulation[k];
      cg_symbol.sample();
    end
  endfunction
endclass
