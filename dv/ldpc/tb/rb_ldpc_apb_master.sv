// LDPC APB master
module rb_ldpc_apb_master
  import rb_tb_pkg::split_words;
  import rb_ldpc_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic [13:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // An access completes at most four clocks after its setup phase. The first access after reset
  // may also wait for the reset synchronizer.
  int ready_limit = 4;
  int first_ready_limit = 64;
  int poll_limit = 200000;
  int poll_interval = 8;
  int errors = 0;
  int transfers = 0;
  time last_end = 0;

  // table entries written without pslverr, for the reads in traffic
  bit [31:0] table_written[bit [13:0]];
  bit after_reset = 1;
  int last_wait = 0;
  bit busy = 0;

  `include "rb_ldpc_defs.vh"
  `include "rb_ldpc_regs.vh"

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
  end

  function automatic void fail(input string text);
    $display("ERROR: apb: %s", text);
    errors++;
  endfunction

  // Run one transfer and wait for pready.
  task automatic transfer(input bit is_write, input bit [13:0] address, input bit [31:0] data,
                          output bit [31:0] read_data, output bit error);
    int wait_clocks;
    int limit;

    // wait for reset and for a transfer of another caller
    while (busy || rst_n !== 1'b1) @(posedge clk);
    busy  = 1;
    limit = after_reset ? first_ready_limit : ready_limit;

    // Leave an idle clock after the previous transfer. Verilator can commit two nonblocking
    // writes of one signal in one time step out of order when they come from different calls.
    if (last_end == $time) @(posedge clk);

    // setup phase
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= is_write;
    paddr   <= address;
    pwdata  <= is_write ? data : 32'h0;
    @(posedge clk);

    // access phase
    penable <= 1'b1;
    wait_clocks = 0;
    do begin
      @(posedge clk);
      wait_clocks++;
    end while (pready !== 1'b1 && wait_clocks < poll_limit);
    read_data = prdata;
    error = pslverr;
    last_wait = wait_clocks;
    if (pready !== 1'b1) begin
      fail($sformatf("%s 0x%04h: no pready", is_write ? "write" : "read", address));
    end else if (wait_clocks > limit) begin
      fail($sformatf(
           "%s 0x%04h: pready after %0d clocks, limit %0d",
           is_write ? "write" : "read",
           address,
           wait_clocks,
           limit
           ));
    end
    if ($isunknown(pslverr) || (!is_write && $isunknown(prdata))) begin
      fail($sformatf("%s 0x%04h: pslverr or prdata unknown", is_write ? "write" : "read", address));
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    last_end = $time;
    after_reset = 0;
    busy = 0;
    transfers++;
  endtask

  // Write, with or without an expected pslverr.
  task automatic write(input bit [13:0] address, input bit [31:0] data, input bit want_error);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, address, data, unused, error);
    if (error != want_error) begin
      fail($sformatf(
           "write 0x%04h = 0x%08h: pslverr %0d, expected %0d", address, data, error, want_error));
    end
    if (!want_error && address >= LDPC_REG_TABLE_BASE) table_written[address] = data;
  endtask

  // Read and compare the masked value; no pslverr expected.
  task automatic check(input bit [13:0] address, input bit [31:0] value, input bit [31:0] mask);
    bit [31:0] data;
    bit error;
    transfer(1'b0, address, 32'h0, data, error);
    if (error) fail($sformatf("read 0x%04h: unexpected pslverr", address));
    if ((data & mask) != value) begin
      fail($sformatf(
           "read 0x%04h gave 0x%08h, masked 0x%08h, expected 0x%08h",
           address,
           data,
           data & mask,
           value
           ));
    end
  endtask

  // Read an address that must answer pslverr; it reads 0.
  task automatic check_error(input bit [13:0] address);
    bit [31:0] data;
    bit error;
    transfer(1'b0, address, 32'h0, data, error);
    if (!error) fail($sformatf("read 0x%04h: no pslverr", address));
    if (data != 32'h0)
      fail($sformatf("read 0x%04h with pslverr gave 0x%08h, expected 0", address, data));
  endtask

  // Read until the masked value matches.
  task automatic poll(input bit [13:0] address, input bit [31:0] value, input bit [31:0] mask);
    bit [31:0] data;
    bit error;
    int waited;
    waited = 0;
    forever begin
      transfer(1'b0, address, 32'h0, data, error);
      if (error) begin
        fail($sformatf("poll 0x%04h: unexpected pslverr", address));
        break;
      end
      if ((data & mask) == value) break;
      if (waited > poll_limit) begin
        fail(
            $sformatf(
            "poll 0x%04h for 0x%08h under 0x%08h timed out, last 0x%08h", address, value, mask, data
            ));
        break;
      end
      repeat (poll_interval) @(posedge clk);
      waited += poll_interval + 2;
    end
  endtask

  // Run one operation given as words: W, WE, R, RE or P; returns 0 for anything else.
  task automatic run_op(input string words[$], output bit parsed);
    wide_t address;
    bit [31:0] first;
    bit [31:0] second;
    parsed = 0;
    if (words.size() < 2 || !parse_hex_digits(
            words[1], 4, address
        ) || address[WideBits-1:14] != 0) begin
      return;
    end
    if ((words[0] == "W" || words[0] == "WE") && words.size() == 3) begin
      parsed = parse_word(words[2], first);
      if (parsed) write(address[13:0], first, words[0] == "WE");
    end else if (words[0] == "R" && words.size() == 4) begin
      parsed = parse_word(words[2], first) && parse_word(words[3], second);
      if (parsed) check(address[13:0], first, second);
    end else if (words[0] == "RE" && words.size() == 2) begin
      parsed = 1;
      check_error(address[13:0]);
    end else if (words[0] == "P" && words.size() == 4) begin
      parsed = parse_word(words[2], first) && parse_word(words[3], second);
      if (parsed) poll(address[13:0], first, second);
    end
  endtask

  // Run a file of APB operations; any line that is not an operation is an error.
  task automatic run_file(input string path, output bit ok);
    int start_errors;
    int operations;
    case_line_t lines[$];
    string words[$];
    start_errors = errors;
    if (!read_case_file(path, lines)) errors++;
    operations = 0;
    foreach (lines[n]) begin
      bit parsed;
      split_words(lines[n].text, words);
      run_op(words, parsed);
      if (!parsed) begin
        fail($sformatf("%s line %0d cannot be parsed: %s", path, lines[n].number, lines[n].text));
        break;
      end
      operations++;
    end
    ok = errors == start_errors;
    $display("apb: %0d operations of %s done, %0d transfers so far", operations, path, transfers);
  endtask

endmodule
