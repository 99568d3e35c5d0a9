// ============================================================================
// tb_ingress_chan.sv : Unit testbench of the channel framing
// ============================================================================

module tb_ingress_chan;
  import sit_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned MAX_COLUMNS = 8;

  int unsigned uploads;
  int unsigned error_pct;
  int unsigned busy_pct;
  int unsigned ready_pct;
  int unsigned gap_pct;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           beat_valid;
  logic            [S_DATA_W-1:0] beat_data;
  sit_s_user_t                    beat_user;
  sit_qrd_params_t                params;
  sit_bank_e                      target_state;
  logic                           ready;
  logic                           empty;
  logic                           upload_start;
  sit_shape_t                     upload_shape;
  logic                           chan_valid;
  logic                           chan_ready;
  sit_chan_req_t                  chan;
  logic                           framing_err;
  logic                           bank_err;

  sit_ingress_chan dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid_i  (beat_valid),
      .beat_data_i   (beat_data),
      .beat_user_i   (beat_user),
      .qrd_params_i  (params),
      .target_bank_i (1'b0),
      .target_state_i(target_state),
      .flip_i        (1'b0),
      .ready_o       (ready),
      .empty_o       (empty),
      .upload_start_o(upload_start),
      .upload_shape_o(upload_shape),
      .chan_valid_o  (chan_valid),
      .chan_ready_i  (chan_ready),
      .chan_o        (chan),
      .framing_err_o (framing_err),
      .bank_err_o    (bank_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference of the channel framing rules
  // ==========================================================================

  typedef struct {
    bit                  token;
    int unsigned         columns;
    logic [SC_W-1:0]     subcarrier;
    bit                  last;
    logic [STREAM_W-1:0] streams;
    logic [S_DATA_W-1:0] data[MAX_COLUMNS];
  } item_t;

  item_t               expected     [$];
  bit                  upload_open;
  bit                  upload_started;
  int unsigned         upload_columns;
  logic [STREAM_W-1:0] upload_streams;
  bit                  matrix_open;
  int unsigned         next_column;
  bit                  matrix_last;
  logic [    SC_W-1:0] matrix_sc;
  logic [S_DATA_W-1:0] matrix_data  [MAX_COLUMNS];
  int unsigned         framing_want;
  int unsigned         bank_want;
  int unsigned         start_want;

  function automatic void push_token();
    item_t token;
    token         = '{default: '0};
    token.token   = 1'b1;
    expected.push_back(token);
  endfunction

  // One channel beat against the response table of the framing section
  function automatic void reference_beat(input int unsigned column, input bit first,
                                         input bit last, input logic [SC_W-1:0] subcarrier,
                                         input logic [S_DATA_W-1:0] data,
                                         input logic [STREAM_W-1:0] streams, input bit bank_free);
    bit    error;
    item_t matrix;
    error = 1'b0;

    // Not the next column: the partial matrix goes, and its last marker
    // ends the upload
    if (matrix_open && (column != next_column)) begin
      error = 1'b1;
      matrix_open = 1'b0;
      if (matrix_last) begin
        if (upload_started) push_token();
        upload_open    = 1'b0;
        upload_started = 1'b0;
      end
    end

    if (column == 0) begin
      if (first) begin
        if (upload_open && upload_started) push_token();
        upload_open    = 1'b1;
        upload_started = bank_free;
        upload_columns = (streams > STREAM_W'(NARROW_STREAMS)) ? 8 : 4;
        upload_streams = streams;
        if (bank_free) start_want++;
        else bank_want++;
      end
      if (upload_open) begin
        matrix_open    = 1'b1;
        next_column    = 1;
        matrix_sc      = subcarrier;
        matrix_last    = last;
        matrix_data[0] = data;
      end else begin
        error = 1'b1;
      end
    end else if (matrix_open && (column == next_column)) begin
      matrix_data[column] = data;
      next_column++;
      if (column == upload_columns - 1) begin
        matrix_open = 1'b0;
        if (upload_started) begin
          matrix.token      = 1'b0;
          matrix.columns    = upload_columns;
          matrix.subcarrier = matrix_sc;
          matrix.last       = matrix_last;
          matrix.streams    = upload_streams;
          matrix.data       = matrix_data;
          expected.push_back(matrix);
        end
        if (matrix_last) begin
          upload_open    = 1'b0;
          upload_started = 1'b0;
        end
      end
    end else begin
      error = 1'b1;
    end
    if (error) framing_want++;
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================

  int unsigned framing_seen;
  int unsigned bank_seen;
  int unsigned start_seen;
  int unsigned mismatches;
  int unsigned matrices;
  int unsigned tokens;
  int unsigned out_column;
  int unsigned wide_matrices;

  always @(posedge clk) begin
    item_t head;
    if (rst_n) begin
      if (framing_err) framing_seen++;
      if (bank_err) bank_seen++;
      if (upload_start) begin
        start_seen++;
        if (upload_shape.n_streams != params.n_streams) begin
          mismatches++;
          $display("upload shape %0d, parameters %0d", upload_shape.n_streams, params.n_streams);
        end
      end

      if (chan_valid && chan_ready) begin
        if (expected.size() == 0) begin
          mismatches++;
          $display("beat sent with nothing expected");
        end else begin
          head = expected[0];
          if (head.token) begin
            if (!chan.end_only) begin
              mismatches++;
              $display("end token expected, column %0d sent", chan.col_idx);
            end
            void'(expected.pop_front());
            tokens++;
          end else begin
            if (chan.end_only || (chan.col_idx != 3'(out_column))
                || (chan.column != head.data[out_column]) || (chan.subcarrier != head.subcarrier)
                || (chan.upload_last != head.last) || (chan.params.n_streams != head.streams)) begin
              mismatches++;
              if (mismatches <= 10) begin
                $display("column %0d of subcarrier %0d differs: end_only %0d col_idx %0d sc %0d",
                         out_column, head.subcarrier, chan.end_only, chan.col_idx,
                         chan.subcarrier);
              end
            end
            out_column++;
            if (out_column == head.columns) begin
              out_column = 0;
              if (head.columns == 8) wide_matrices++;
              void'(expected.pop_front());
              matrices++;
            end
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    chan_ready <= ($urandom % 100) < ready_pct;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned beats;

  task automatic send(input int unsigned column, input bit first, input bit last,
                      input logic [SC_W-1:0] subcarrier);
    bit bank_free;
    while (!ready || (($urandom % 100) < gap_pct)) @(negedge clk);
    bank_free    = ($urandom % 100) >= busy_pct;
    target_state = bank_free ? BANK_FREE : BANK_LOADED;
    for (int word = 0; word < S_DATA_W / 32; word++) beat_data[32*word+:32] = $urandom;
    beat_user              = '0;
    beat_user.channel      = 1'b1;
    beat_user.column       = column[1:0];
    beat_user.column_hi    = column[2];
    beat_user.upload_first = first;
    beat_user.upload_last  = last;
    beat_user.subcarrier   = subcarrier;
    beat_valid             = 1'b1;
    reference_beat(column, first, last, subcarrier, beat_data, params.n_streams, bank_free);
    @(negedge clk);
    beat_valid = 1'b0;
    beats++;
  endtask

  // One matrix with at most one framing fault
  task automatic send_matrix(input int unsigned columns, input bit first, input bit last,
                             input logic [SC_W-1:0] subcarrier);
    int unsigned fault;
    int unsigned column;
    fault = (($urandom % 100) < error_pct) ? 1 + $urandom % 6 : 0;
    if (fault == 1) send(0, 1'b0, 1'b0, subcarrier);
    for (int unsigned c = 0; c < columns; c++) begin
      column = c;
      if ((fault == 2) && (c == columns - 1)) continue;
      if ((fault == 3) && (c == 2)) column = 3;
      if ((fault == 4) && (c == 2)) send(1, 1'b0, last, subcarrier);
      if ((fault == 5) && (c == 3)) column = 4 + $urandom % 4;
      send(column, first && (c == 0), last, subcarrier);
    end
    if (fault == 6) send(4 + $urandom % 4, 1'b0, 1'b0, subcarrier);
  endtask

  initial begin
    int unsigned count;
    int unsigned columns;
    if (!$value$plusargs("uploads=%d", uploads)) uploads = 400;
    if (!$value$plusargs("error_pct=%d", error_pct)) error_pct = 30;
    if (!$value$plusargs("busy_pct=%d", busy_pct)) busy_pct = 10;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 25;

    rst_n        = 1'b0;
    beat_valid   = 1'b0;
    beat_data    = '0;
    beat_user    = '0;
    params       = '0;
    target_state = BANK_FREE;
    chan_ready   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The stream count may change inside an upload, and only the one at
    // its first beat counts
    for (int unsigned upload = 0; upload < uploads; upload++) begin
      count            = 1 + $urandom % 4;
      params.n_streams = STREAM_W'(1 + $urandom % STREAMS);
      columns          = (params.n_streams > STREAM_W'(NARROW_STREAMS)) ? 8 : 4;
      for (int unsigned matrix = 0; matrix < count; matrix++) begin
        send_matrix(columns, matrix == 0, matrix == count - 1, SC_W'(matrix));
        if ($urandom % 3 == 0) params.n_streams = STREAM_W'(1 + $urandom % STREAMS);
      end
    end

    ready_pct = 100;
    repeat (100) @(negedge clk);
    $display("framing: %0d beats, %0d matrices (%0d of eight columns), %0d end tokens, %0d left",
             beats, matrices, wide_matrices, tokens, expected.size());
    $display("framing: framing errors %0d of %0d, bank errors %0d of %0d, starts %0d of %0d",
             framing_seen, framing_want, bank_seen, bank_want, start_seen, start_want);
    if ((mismatches == 0) && (expected.size() == 0) && (framing_seen == framing_want)
        && (bank_seen == bank_want) && (start_seen == start_want) && (wide_matrices != 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
