// ============================================================================
// sit_tb_drivers.svh : APB driver, stream source and stream sink
// ============================================================================

// ============================================================================
// APB driver
// ============================================================================

class sit_apb_driver;
  virtual sit_apb_if    vif;
  virtual sit_tb_ctl_if ctl;
  semaphore             lock;

  function new(virtual sit_apb_if apb_vif, virtual sit_tb_ctl_if ctl_vif);
    vif  = apb_vif;
    ctl  = ctl_vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  // One access; done is 0 when a reset cut it short
  task access (bit write, int addr, int data, int strb, output int rdata, output bit slverr,
               output bit done);
    lock.get();
    done   = 1'b0;
    rdata  = 0;
    slverr = 1'b0;

    @(negedge vif.clk);
    while (!ctl.released) @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = 12'(addr);
    vif.pwdata  = data;
    vif.pstrb   = write ? 4'(strb) : 4'h0;
    vif.pprot   = 3'($urandom_range(7, 0));

    @(negedge vif.clk);
    if (ctl.released) begin
      vif.penable = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!ctl.released || !ctl.rst_n) break;
        if (vif.pready) begin
          rdata  = vif.prdata;
          slverr = vif.pslverr;
          done   = 1'b1;
          break;
        end
      end
      @(negedge vif.clk);
    end
    idle();
    lock.put();
  endtask

  task write(int addr, int data, output bit slverr, input int strb = 'hF);
    int rdata;
    bit done;
    access (1'b1, addr, data, strb, rdata, slverr, done);
  endtask

  task read(int addr, output int data, output bit slverr);
    bit done;
    access (1'b0, addr, 0, 0, data, slverr, done);
  endtask
endclass

// ============================================================================
// Stream source: channel uploads and data vectors
// ============================================================================

class sit_source;
  virtual sit_axis_in_if vif;
  virtual sit_tb_ctl_if  ctl;
  sit_beat               queue       [$];
  sit_beat               current;
  int unsigned           wait_left;
  int unsigned           transferred;
  mailbox #(sit_beat)    sent;

  function new(virtual sit_axis_in_if in_vif, virtual sit_tb_ctl_if ctl_vif);
    vif  = in_vif;
    ctl  = ctl_vif;
    sent = new();
  endfunction

  function void push(sit_beat beat);
    queue.push_back(beat);
  endfunction

  function void flush();
    queue.delete();
    current   = null;
    wait_left = 0;
  endfunction

  function bit busy();
    return current != null || queue.size() != 0;
  endfunction

  task run();
    vif.tvalid = 1'b0;
    vif.tdata  = '0;
    vif.tuser  = '0;
    forever begin
      @(negedge vif.clk);
      if (!ctl.released) begin
        current = null;
        wait_left = 0;
        vif.tvalid = 1'b0;
      end else begin
        if (current == null && queue.size() != 0) begin
          current   = queue.pop_front();
          wait_left = current.gap;
        end
        if (current != null && wait_left == 0) begin
          vif.tvalid = 1'b1;
          vif.tdata  = current.tdata;
          vif.tuser  = current.tuser;
        end else begin
          if (wait_left != 0) wait_left--;
          vif.tvalid = 1'b0;
          vif.tdata  = {8{$urandom}};
          vif.tuser  = S_USER_W'($urandom);
        end
      end

      @(posedge vif.clk);
      if (ctl.live() && vif.tvalid && vif.tready && current != null) begin
        if (current.symbol != null && current.is_sos()) begin
          current.symbol.started = 1'b1;
          current.symbol.t0 = ctl.cycle;
        end
        transferred++;
        void'(sent.try_put(current));
        current = null;
      end
    end
  endtask
endclass

// ============================================================================
// Stream sink with programmable backpressure
// ============================================================================

typedef enum int {
  SINK_ALWAYS,
  SINK_RANDOM,
  SINK_WAIT_VALID,
  SINK_STALL
} sit_sink_mode_e;

class sit_sink;
  virtual sit_axis_out_if vif;
  virtual sit_tb_ctl_if   ctl;
  sit_sink_mode_e         mode          = SINK_ALWAYS;
  int unsigned            ready_percent = 50;
  int unsigned            wait_cycles   = 2;
  int unsigned            waited;
  bit                     ever_stalled;

  function new(virtual sit_axis_out_if out_vif, virtual sit_tb_ctl_if ctl_vif);
    vif = out_vif;
    ctl = ctl_vif;
  endfunction

  function void set_mode(sit_sink_mode_e new_mode, int unsigned percent = 50,
                         int unsigned delay = 2);
    mode = new_mode;
    ready_percent = percent;
    wait_cycles = delay;
    waited = 0;
    if (new_mode != SINK_ALWAYS) ever_stalled = 1'b1;
  endfunction

  task run();
    vif.tready = 1'b0;
    forever begin
      @(negedge vif.clk);
      case (mode)
        SINK_ALWAYS: vif.tready = 1'b1;
        SINK_RANDOM: vif.tready = ($urandom_range(99, 0) < ready_percent);
        SINK_STALL:  vif.tready = 1'b0;
        default: begin
          // Ready is raised only after tvalid has been seen for a while
          if (vif.tvalid) begin
            vif.tready = (waited >= wait_cycles);
            waited++;
          end else begin
            vif.tready = 1'b0;
            waited = 0;
          end
        end
      endcase
      @(posedge vif.clk);
      if (vif.tvalid && vif.tready) waited = 0;
    end
  endtask
endclass
