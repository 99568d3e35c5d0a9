// ============================================================================
// sit_tests_files.svh : Stimulus from generator vector files
// ============================================================================

// Drives a case written by the vector generator (folder in +GEN_DIR) and
// checks every detected vector against the model and its hard decision
// against the generator's floating-point exhaustive ML
class test_gen_file extends sit_test;
  string     folder;
  sit_desc   desc;
  int        ml_index[int]    [2*STREAMS];
  sit_symbol symbols      [$];

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function int open_file(string name);
    int fd = $fopen({folder, "/", name}, "r");
    if (fd == 0) env.sb.fail($sformatf("cannot open %s/%s", folder, name));
    return fd;
  endfunction

  // Descriptor fields as written in desc.txt
  function void read_descriptor();
    int                     fd = open_file("desc.txt");
    string                  line;
    string                  field;
    int                     values                     [STREAMS];
    bit    [LABEL_BITS-1:0] table_bits;
    desc = new();
    desc.set_plain(1, 1, 0, 160, 4, 1);
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", field));
      case (field)
        "n_streams":     void'($sscanf(line, "%s %d", field, desc.n_streams));
        "n_antennas":    void'($sscanf(line, "%s %d", field, desc.n_antennas));
        "mmse_en":       void'($sscanf(line, "%s %d", field, desc.mmse_en));
        "soft_en":       void'($sscanf(line, "%s %d", field, desc.soft_en));
        "early_keep":    void'($sscanf(line, "%s %d", field, desc.early_keep));
        "llr_scale":     void'($sscanf(line, "%s %d", field, desc.llr_scale));
        "llr_clip":      void'($sscanf(line, "%s %d", field, desc.llr_clip));
        "budget_policy": void'($sscanf(line, "%s %d", field, desc.budget_policy));
        "budget_cap":    void'($sscanf(line, "%s %d", field, desc.cap));
        "pool_size":     void'($sscanf(line, "%s %d", field, desc.pool));
        "latency_d":     void'($sscanf(line, "%s %d", field, desc.latency_d));
        "cadence_c":     void'($sscanf(line, "%s %d", field, desc.cadence_c));
        "n_vec":         void'($sscanf(line, "%s %d", field, desc.n_vec));
        "modulation": begin
          values = '{default: 0};
          void'($sscanf(line, "%s %d %d %d %d %d %d %d %d", field, values[0], values[1], values[2],
                        values[3], values[4], values[5], values[6], values[7]));
          foreach (values[k]) desc.modulation[k] = values[k];
        end
        "sigma2": begin
          values = '{default: 0};
          void'($sscanf(line, "%s %d %d %d %d %d %d %d %d", field, values[0], values[1], values[2],
                        values[3], values[4], values[5], values[6], values[7]));
          foreach (values[k]) desc.sigma2[k] = values[k];
        end
        "label_i", "label_q": begin
          void'($sscanf(line, "%s %h", field, table_bits));
          if (table_bits != gray_table())
            env.sb.fail($sformatf(
                        "%s of the case is not the Gray table the bench checks with", field));
        end
        default:         ;
      endcase
    end
    $fclose(fd);
    $display("case %s: %s", folder, desc.describe());
  endfunction

  function bit [LABEL_BITS-1:0] gray_table();
    bit [LABEL_BITS-1:0] table_bits = '0;
    for (int p = 1; p <= 6; p++) begin
      for (int i = 0; i < (1 << p); i++) begin
        for (int b = 0; b < p; b++) table_bits[label_offset_of(p)+p*i+b] = 1'((gray(i) >> b) & 1);
      end
    end
    return table_bits;
  endfunction

  // Floating-point ML point indices per vector
  function void read_expected();
    int    fd = open_file("expected.txt");
    string line;
    int    sym;
    int    vec;
    int    idx[2*STREAMS];
    int    count;
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      idx   = '{default: 0};
      count = $sscanf(
          line,
          "%d %d | %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          sym,
          vec,
          idx[0],
          idx[1],
          idx[2],
          idx[3],
          idx[4],
          idx[5],
          idx[6],
          idx[7],
          idx[8],
          idx[9],
          idx[10],
          idx[11],
          idx[12],
          idx[13],
          idx[14],
          idx[15]
      );
      if (count < 2 + 2 * int'(desc.n_streams)) begin
        env.sb.fail($sformatf("unparsed line of expected.txt: %s", line));
        continue;
      end
      ml_index[(sym<<11)|vec] = idx;
    end
    $fclose(fd);
  endfunction

  // Register writes, the commit last
  task program_registers();
    int    fd = open_file("program.txt");
    string line;
    string kind;
    int    addr;
    int    data;
    bit    slverr;
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %h %h", kind, addr, data) != 3 || kind != "W") begin
        env.sb.fail($sformatf("unparsed line of program.txt: %s", line));
        continue;
      end
      env.apb.write(addr, data, slverr);
      if (slverr) env.sb.fail($sformatf("write of 0x%03h from program.txt refused", addr));
    end
    $fclose(fd);
  endtask

  // Expected hard bit of every LLR byte from the ML point indices
  function void fill_bits(sit_vector vector, int idx[2*STREAMS]);
    int per_stream = desc.bytes_per_stream();
    foreach (vector.tx_bit[b]) vector.tx_bit[b] = -1;
    for (int k = 0; k < int'(desc.n_streams); k++) begin
      int p_i = bits_i(desc.modulation[k]);
      int p_q = bits_q(desc.modulation[k]);
      for (int b = 0; b < p_i; b++) vector.tx_bit[per_stream*k+b] = (gray(idx[2*k]) >> b) & 1;
      for (int b = 0; b < p_q; b++)
        vector.tx_bit[per_stream*k+p_i+b] = (gray(idx[2*k+1]) >> b) & 1;
    end
  endfunction

  task drive_beats();
    int                fd = open_file("beats.hex");
    string             line;
    bit        [S_USER_W-1:0] tuser;
    bit        [255:0] tdata;
    sit_symbol         current;
    int                beats = 0;
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      sit_beat beat;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", tuser, tdata) != 2) begin
        env.sb.fail($sformatf("unparsed line of beats.hex: %s", line));
        continue;
      end
      beat = new();
      beat.tuser = tuser;
      beat.tdata = tdata;
      beat.gap = $urandom_range(2, 0);
      if (!tuser[0] && tuser[1]) begin
        current = env.build_symbol(desc, 0.0, 1'b1);
        foreach (current.vectors[n]) current.vectors[n].tx_bit = '{default: -1};
        symbols.push_back(current);
        beat.symbol = current;
      end
      if (!tuser[0] && current != null) begin
        int vec = int'(tuser[15:6]);
        int key = ((current.sym_idx) << 11) | vec;
        if (ml_index.exists(key) && vec < current.vectors.size())
          fill_bits(current.vectors[vec], ml_index[key]);
      end
      while (env.src.queue.size() > 64) env.cycles(16);
      env.src.push(beat);
      beats++;
    end
    $fclose(fd);
    $display("case %s: %0d beats queued, %0d symbols", folder, beats, symbols.size());
  endtask

  task body();
    if (!$value$plusargs("GEN_DIR=%s", folder)) begin
      env.sb.fail("no +GEN_DIR given");
      return;
    end
    read_descriptor();
    read_expected();
    program_registers();
    drive_beats();
    env.drain();
  endtask
endclass
