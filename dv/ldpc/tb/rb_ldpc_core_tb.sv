// LDPC decoder core testbench
module rb_ldpc_core_tb;
  import rb_tb_pkg::split_words;
  import rb_ldpc_tb_pkg::*;

  `include "rb_ldpc_defs.vh"

  localparam int TableSize = 1 << LDPC_TADDR_W;
  localparam int MaxErrors = 40;
  localparam int HoldClocks = 20000;

  // one codeword of core.txt
  typedef struct {
    bit [LDPC_PAR_W-1:0] params;
    int                  z;
    int                  nb;
    int                  mb;
    int                  k;
    int                  iterations;
    int                  first_column;
    int                  columns;
    bit [LDPC_RES_W-1:0] status;
    bit                  has_status;
    int                  first_beat;
    int                  beats;
    int                  line;
  } codeword_t;

  logic                            clk;
  logic                            rst_n;
  longint                          cycle;

  // core ports
  logic                            ld_free_o;
  logic                            ld_we_i;
  logic      [     LDPC_COL_W-1:0] ld_col_i;
  logic      [  LDPC_COLUMN_W-1:0] ld_data_i;
  logic                            ld_start_i;
  logic      [     LDPC_PAR_W-1:0] ld_params_i;
  logic                            tbl_req_o;
  logic      [   LDPC_TADDR_W-1:0] tbl_addr_o;
  logic                            tbl_gnt_i;
  logic      [      LDPC_TE_W-1:0] tbl_data_i;
  logic                            res_valid_o;
  logic      [     LDPC_RES_W-1:0] res_status_o;
  logic                            res_rd_i;
  logic      [LDPC_OUT_BEAT_W-1:0] res_beat_i;
  logic      [    LDPC_BEAT_W-1:0] res_data_o;
  logic                            res_done_i;
  logic                            busy_o;

  // case contents
  string                           case_dir;
  int                              seed;
  bit        [      LDPC_TE_W-1:0] table_copy                  [TableSize];
  int                              table_lines;
  codeword_t                       codewords                   [        $];
  wide_t                           columns                     [        $];
  bit        [    LDPC_BEAT_W-1:0] beats                       [        $];

  // settings
  int                              grant_percent = 70;
  int                              load_gap_percent = 20;
  int                              read_gap_percent = 30;
  int                              reread_percent = 10;
  int                              done_with_read_percent = 30;
  int                              hold_percent = 25;
  longint                          watchdog_clocks = 0;

  // random streams
  localparam bit [1:0] GrantStream = 0;
  localparam bit [1:0] LoadStream = 1;
  localparam bit [1:0] ReadStream = 2;
  localparam bit [1:0] FillStream = 3;
  int unsigned                    streams             [4];

  // progress and verdict
  int                             errors = 0;
  int                             loaded = 0;
  int                             checked = 0;
  int                             beats_checked = 0;
  longint                         table_reads = 0;
  longint                         grants_denied = 0;
  bit                             out_of_reset = 0;
  bit                             finished = 0;

  // state shared by the reader and the monitors
  int                             reading = -1;
  logic        [  LDPC_RES_W-1:0] held_status;
  int                             read_base = 0;
  bit                             data_pending = 0;
  int                             data_index = 0;
  int                             data_codeword = 0;
  int                             data_base = 0;
  longint                         starts = 0;
  longint                         dones = 0;
  bit                             partial_load = 0;
  bit                             free_before = 0;
  bit                             start_before = 0;
  bit                             request_waiting = 0;
  bit          [LDPC_TADDR_W-1:0] waiting_address;

  rb_ldpc_core #(
      .CORE_ID(0)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ld_free_o   (ld_free_o),
      .ld_we_i     (ld_we_i),
      .ld_col_i    (ld_col_i),
      .ld_data_i   (ld_data_i),
      .ld_start_i  (ld_start_i),
      .ld_params_i (ld_params_i),
      .tbl_req_o   (tbl_req_o),
      .tbl_addr_o  (tbl_addr_o),
      .tbl_gnt_i   (tbl_gnt_i),
      .tbl_data_i  (tbl_data_i),
      .res_valid_o (res_valid_o),
      .res_status_o(res_status_o),
      .res_rd_i    (res_rd_i),
      .res_beat_i  (res_beat_i),
      .res_data_o  (res_data_o),
      .res_done_i  (res_done_i),
      .busy_o      (busy_o)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Draw from one random stream: a percentage decision, a value below a limit, or 32 bits.
  function automatic int unsigned next_of(input bit [1:0] stream);
    streams[stream] = rb_tb_pkg::next_random(streams[stream]);
    return streams[stream];
  endfunction

  function automatic bit chance(input bit [1:0] stream, input int percent);
    return int'(next_of(stream) % 100) < percent;
  endfunction

  function automatic int draw(input bit [1:0] stream, input int limit);
    return (limit <= 0) ? 0 : int'(next_of(stream) % $unsigned(limit));
  endfunction

  function automatic void fail(input string text);
    $display("ERROR: core_tb: clock %0d: %s", cycle, text);
    errors++;
  endfunction

  // End the run with its verdict.
  task automatic finish_run();
    if (finished) return;
    finished = 1;
    $display("core_tb: %0d of %0d codewords checked, %0d beats, %0d table reads, %0d clocks denied",
             checked, codewords.size(), beats_checked, table_reads, grants_denied);
    if (errors == 0 && checked > 0 && checked == codewords.size()) begin
      $display("PASS rb_ldpc_core_tb %s", case_dir);
      $finish;
    end else begin
      if (errors == 0) fail("not every codeword was checked");
      $fatal(1, "FAIL rb_ldpc_core_tb %s: %0d errors", case_dir, errors);
    end
  endtask

  // Read the fields of a params word.
  function automatic codeword_t decode_params(input bit [LDPC_PAR_W-1:0] params);
    codeword_t word;
    word = '{default: 0};
    word.params = params;
    word.z = int'(params[LDPC_PAR_Z_LSB+:LDPC_Z_W]);
    word.nb = int'(params[LDPC_PAR_NB_LSB+:LDPC_NB_W]);
    word.mb = int'(params[LDPC_PAR_MB_LSB+:LDPC_MB_W]);
    word.iterations = int'(params[LDPC_PAR_ITER_LSB+:LDPC_ITER_W]);
    word.k = (word.nb - word.mb) * word.z;
    return word;
  endfunction

  // Close the codeword being read from core.txt; false when it is incomplete.
  function automatic bit close_codeword(input codeword_t word, input string path);
    int want;
    if (word.columns != word.nb || !word.has_status) begin
      $display("ERROR: core_tb: %s line %0d: codeword with %0d of %0d columns%s", path, word.line,
               word.columns, word.nb, word.has_status ? "" : " and no E line");
      return 0;
    end
    want = word.status[LDPC_RES_TABLE_ERR] ? 0 : (word.k + LDPC_BEAT_W - 1) / LDPC_BEAT_W;
    if (word.beats != want) begin
      $display("ERROR: core_tb: %s line %0d: %0d B lines, expected %0d", path, word.line,
               word.beats, want);
      return 0;
    end
    codewords.push_back(word);
    return 1;
  endfunction

  // Parse one line of core.txt into the codeword being read.
  function automatic bit parse_line(input string words[$], ref codeword_t word, ref bit open);
    longint number;
    wide_t value;
    bit [LDPC_TADDR_W-1:0] address;
    case (words[0])
      "T": begin
        if (words.size() != 3 || open || codewords.size() > 0) return 0;
        if (!parse_hex_digits(words[1], 3, value) || value[WideBits-1:LDPC_TADDR_W] != 0) return 0;
        address = value[LDPC_TADDR_W-1:0];
        if (!parse_hex_digits(words[2], 3, value)) return 0;
        table_copy[address] = value[LDPC_TE_W-1:0];
        table_lines++;
        return 1;
      end
      "P": begin
        if (words.size() != 2 || !parse_hex_digits(words[1], 8, value)) return 0;
        if (value[WideBits-1:LDPC_PAR_W] != 0) return 0;
        word = decode_params(value[LDPC_PAR_W-1:0]);
        if (word.z < LDPC_ZMIN || word.z > LDPC_ZMAX || word.nb < 3 || word.nb > LDPC_NB_MAX ||
            word.mb < LDPC_MB_MIN || word.mb > LDPC_MB_MAX || word.mb >= word.nb ||
            word.iterations < 1 || word.iterations > LDPC_ITER_MAX) begin
          return 0;
        end
        word.first_column = columns.size();
        word.first_beat = beats.size();
        open = 1;
        return 1;
      end
      "L": begin
        if (words.size() != 3 || !open || word.has_status) return 0;
        if (!parse_range(words[1], longint'(word.columns), longint'(word.columns), number))
          return 0;
        if (number >= longint'(word.nb) || !parse_hex_digits(words[2], LDPC_COLUMN_W / 4, value))
          return 0;
        if ((value >> (LDPC_LLR_W * word.z)) != 0) return 0;
        columns.push_back(value);
        word.columns++;
        return 1;
      end
      "E": begin
        if (words.size() != 2 || !open || word.has_status || word.columns != word.nb) return 0;
        if (!parse_hex_digits(words[1], 5, value)) return 0;
        word.status = value[LDPC_RES_W-1:0];
        word.has_status = 1;
        return 1;
      end
      "B": begin
        if (words.size() != 3 || !open || !word.has_status) return 0;
        if (!parse_range(words[1], longint'(word.beats), longint'(word.beats), number)) return 0;
        if (!parse_hex_digits(words[2], LDPC_BEAT_W / 4, value)) return 0;
        beats.push_back(value[LDPC_BEAT_W-1:0]);
        word.beats++;
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  // Read core.txt; any line that does not parse is an error.
  task automatic load_case(input string path, output bit ok);
    case_line_t lines[$];
    string words[$];
    codeword_t word;
    bit open;
    open = 0;
    word = '{default: 0};
    ok   = read_case_file(path, lines);
    foreach (lines[n]) begin
      split_words(lines[n].text, words);

      // close the previous codeword at its successor
      if (words[0] == "P" && open) begin
        if (!close_codeword(word, path)) begin
          ok = 0;
          break;
        end
        open = 0;
      end
      if (!parse_line(words, word, open)) begin
        $display("ERROR: core_tb: %s line %0d cannot be parsed: %s", path, lines[n].number,
                 lines[n].text);
        ok = 0;
        break;
      end
      if (words[0] == "P") word.line = lines[n].number;
    end
    if (ok && open) ok = close_codeword(word, path);
    if (ok && codewords.size() == 0) begin
      $display("ERROR: core_tb: %s holds no codeword", path);
      ok = 0;
    end
    if (!ok) errors++;
    $display("core_tb: %0d table entries, %0d codewords, %0d columns, %0d beats from %s",
             table_lines, codewords.size(), columns.size(), beats.size(), path);
  endtask

  // Fill a column with noise, for the clocks in which the loading port is idle.
  function automatic wide_t noise_column();
    wide_t value;
    for (int word = 0; word < WideBits / 32; word++) begin
      value[32*word+:32] = next_of(FillStream);
    end
    return value;
  endfunction

  // Serve the table copy: random grants, the entry in the clock after a grant, noise otherwise.
  always @(posedge clk) begin
    if (out_of_reset) begin
      if (tbl_req_o === 1'b1 && $isunknown(tbl_addr_o)) fail("tbl_addr_o unknown with tbl_req_o");
      if (request_waiting && (tbl_req_o !== 1'b1 || tbl_addr_o !== waiting_address)) begin
        fail($sformatf("request for 0x%03h withdrawn or changed before its grant", waiting_address
             ));
      end
      request_waiting = tbl_req_o === 1'b1 && !tbl_gnt_i;
      waiting_address = tbl_addr_o;
      if (tbl_req_o === 1'b1 && tbl_gnt_i) table_reads++;
      if (tbl_req_o === 1'b1 && !tbl_gnt_i) grants_denied++;
    end
    if (tbl_req_o === 1'b1 && tbl_gnt_i && !$isunknown(tbl_addr_o)) begin
      tbl_data_i <= table_copy[tbl_addr_o];
    end else begin
      tbl_data_i <= LDPC_TE_W'(next_of(FillStream));
    end
    tbl_gnt_i <= chance(GrantStream, grant_percent);
  end

  // Check the control outputs, ld_free_o, busy_o and the held result.
  always @(posedge clk) begin
    if (out_of_reset) begin
      if ($isunknown({ld_free_o, tbl_req_o, res_valid_o, busy_o})) begin
        fail($sformatf(
             "control output unknown: ld_free %b tbl_req %b res_valid %b busy %b",
             ld_free_o,
             tbl_req_o,
             res_valid_o,
             busy_o
             ));
      end
      if (res_valid_o === 1'b1 && $isunknown(res_status_o)) fail("res_status_o unknown");

      // ld_free_o falls only in the clock after ld_start_i
      if (free_before && ld_free_o === 1'b0 && !start_before)
        fail("ld_free_o fell without ld_start_i");

      // busy_o while the core holds a codeword
      if (starts > dones && busy_o !== 1'b1) begin
        fail($sformatf("busy_o low while the core holds %0d codewords", starts - dones));
      end
      if (starts == dones && !partial_load && busy_o !== 1'b0) fail("busy_o high with no codeword");

      // the result being read stays in place until res_done_i
      if (reading >= 0 && (res_valid_o !== 1'b1 || res_status_o !== held_status)) begin
        fail($sformatf(
             "codeword %0d: res_valid %b status 0x%05h changed from 0x%05h before res_done",
             reading,
             res_valid_o,
             res_status_o,
             held_status
             ));
      end

      // data of the read in the previous clock
      if (data_pending) begin
        if (res_data_o !== beats[data_index]) begin
          fail($sformatf(
               "codeword %0d beat %0d: res_data 0x%032h, expected 0x%032h",
               data_codeword,
               data_index - data_base,
               res_data_o,
               beats[data_index]
               ));
        end
        beats_checked++;
      end
    end
    free_before = ld_free_o === 1'b1;
    start_before = ld_start_i;
    data_pending = res_rd_i;
    data_codeword = reading;
    data_base = read_base;
    data_index = read_base + int'(res_beat_i);
    if (ld_we_i) partial_load = 1;
    if (ld_start_i) begin
      starts++;
      partial_load = 0;
    end
    if (res_done_i) dones++;
  end

  // Load every codeword when the loading buffer is free, with random gaps.
  task automatic load_codewords();
    foreach (codewords[n]) begin
      codeword_t word;
      word = codewords[n];
      do @(posedge clk); while (ld_free_o !== 1'b1);
      ld_params_i <= word.params;
      for (int column = 0; column < word.nb; column++) begin
        while (chance(
            LoadStream, load_gap_percent
        )) begin
          ld_we_i   <= 1'b0;
          ld_col_i  <= LDPC_COL_W'(draw(LoadStream, LDPC_NB_MAX));
          ld_data_i <= noise_column();
          @(posedge clk);
        end
        ld_we_i   <= 1'b1;
        ld_col_i  <= LDPC_COL_W'(column);
        ld_data_i <= columns[word.first_column+column];
        @(posedge clk);
      end
      ld_we_i   <= 1'b0;
      ld_data_i <= noise_column();
      while (chance(LoadStream, load_gap_percent)) @(posedge clk);
      ld_start_i <= 1'b1;
      @(posedge clk);
      ld_start_i <= 1'b0;
      loaded++;
      $display("core_tb: codeword %0d loaded at clock %0d (Z %0d, nb %0d, mb %0d)", n, cycle,
               word.z, word.nb, word.mb);
    end
  endtask

  // Read every result in order, with random delays, then pop it.
  task automatic read_results();
    foreach (codewords[n]) begin
      codeword_t word;
      bit done_with_read;
      word = codewords[n];
      // Now and then leave the results unread for a while, so that the core fills both of its
      // output slots and stops.
      if (chance(ReadStream, hold_percent)) repeat (draw(ReadStream, HoldClocks)) @(posedge clk);
      do @(posedge clk); while (res_valid_o !== 1'b1);
      if (res_status_o !== word.status) begin
        fail($sformatf(
             "codeword %0d: res_status 0x%05h, expected 0x%05h", n, res_status_o, word.status));
      end
      reading        = n;
      held_status    = res_status_o;
      read_base      = word.first_beat;

      // Read the beats in order, now and then a random one again. Pop the codeword with its last
      // read at random, which is as legal as a pop after the data.
      done_with_read = word.beats > 0 && chance(ReadStream, done_with_read_percent);
      for (int beat = 0; beat < word.beats; beat++) begin
        while (chance(
            ReadStream, read_gap_percent
        )) begin
          res_rd_i <= 1'b0;
          @(posedge clk);
        end
        if (chance(ReadStream, reread_percent)) begin
          res_rd_i   <= 1'b1;
          res_beat_i <= LDPC_OUT_BEAT_W'(draw(ReadStream, word.beats));
          @(posedge clk);
        end
        res_rd_i   <= 1'b1;
        res_beat_i <= LDPC_OUT_BEAT_W'(beat);
        if (done_with_read && beat == word.beats - 1) res_done_i <= 1'b1;
        @(posedge clk);
      end
      res_rd_i <= 1'b0;

      // pop it
      if (!done_with_read) begin
        @(posedge clk);
        while (chance(ReadStream, read_gap_percent)) @(posedge clk);
        res_done_i <= 1'b1;
        @(posedge clk);
      end
      res_done_i <= 1'b0;
      reading = -1;
      checked++;
      $display("core_tb: codeword %0d checked at clock %0d: status 0x%05h, %0d beats", n, cycle,
               word.status, word.beats);
    end
  endtask

  // Stop a hung run, or one past the error limit.
  always @(posedge clk) begin
    if (watchdog_clocks > 0 && cycle >= watchdog_clocks) begin
      fail($sformatf("watchdog expired, %0d codewords loaded, %0d checked", loaded, checked));
      finish_run();
    end
    if (errors >= MaxErrors) begin
      $display("ERROR: core_tb: stopping after %0d errors", errors);
      finish_run();
    end
    if (cycle > 0 && cycle % 100000 == 0) begin
      $display("core_tb: clock %0d, %0d codewords loaded, %0d checked", cycle, loaded, checked);
    end
  end

  // Main sequence
  initial begin
    bit ok;
    int percent;

    // Give the reset a falling edge before the first clock edge.
    rst_n       = 1'b1;
    ld_we_i     = 1'b0;
    ld_col_i    = '0;
    ld_data_i   = '0;
    ld_start_i  = 1'b0;
    ld_params_i = '0;
    tbl_gnt_i   = 1'b0;
    tbl_data_i  = '0;
    res_rd_i    = 1'b0;
    res_beat_i  = '0;
    res_done_i  = 1'b0;
    #(HalfPeriodPs / 2) rst_n = 1'b0;

    // Read the plusargs and the case.
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=<folder>");
      finish_run();
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("grant=%d", percent)) grant_percent = percent;
    if ($value$plusargs("load_gap=%d", percent)) load_gap_percent = percent;
    if ($value$plusargs("read_gap=%d", percent)) read_gap_percent = percent;
    if ($value$plusargs("hold=%d", percent)) hold_percent = percent;
    void'($value$plusargs("watchdog=%d", watchdog_clocks));
    if (grant_percent < 50 || grant_percent > 100 || load_gap_percent < 0 ||
        load_gap_percent > 90 || read_gap_percent < 0 || read_gap_percent > 90 ||
        hold_percent < 0 || hold_percent > 100) begin
      fail("grants below 50% or gaps above 90%");
      finish_run();
    end
    foreach (streams[n]) begin
      streams[n] = $unsigned(seed) * 32'd2654435761 + $unsigned(n) * 32'd40503 + 32'd1;
    end

    // Leave entries without a T line as noise, as the table RAM is after reset.
    foreach (table_copy[a]) begin
      table_copy[a] = LDPC_TE_W'(next_of(FillStream));
    end
    load_case({case_dir, "/core.txt"}, ok);
    if (!ok) begin
      fail("the case cannot be loaded");
      finish_run();
    end

    // Allow each codeword its iterations over the largest table, with half the grants denied.
    if (watchdog_clocks == 0) begin
      watchdog_clocks = 20000;
      foreach (codewords[n]) begin
        watchdog_clocks += 4 * (longint'(codewords[n].iterations) + 1) *
            (LDPC_ENTRIES + 32 * longint'(codewords[n].mb)) + 4 * codewords[n].nb + longint'(HoldClocks);
      end
    end
    $display(
        "core_tb: case %s, seed %0d, grants %0d%%, load gaps %0d%%, read gaps %0d%%, holds %0d%%, watchdog %0d clocks",
        case_dir, seed, grant_percent, load_gap_percent, read_gap_percent, hold_percent,
        watchdog_clocks);

    // Release reset between clock edges, then load and read from the first clock.
    repeat (ResetClocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    out_of_reset = 1;
    $display("core_tb: reset released at clock %0d", cycle);
    fork
      load_codewords();
      read_results();
    join

    // The core must end empty.
    repeat (4) @(posedge clk);
    if (res_valid_o !== 1'b0 || busy_o !== 1'b0 || ld_free_o !== 1'b1) begin
      fail($sformatf(
           "core not empty at the end: res_valid %b busy %b ld_free %b",
           res_valid_o,
           busy_o,
           ld_free_o
           ));
    end
    finish_run();
  end

endmodule
