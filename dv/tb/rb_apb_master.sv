// APB master
module rb_apb_master
  import rb_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic [15:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // last value written to each address, for the checkers
  bit  [31:0] written             [bit [15:0]];

  int         ready_limit = 5000;
  int         poll_limit = 500000;
  int         poll_interval = 16;
  int         errors = 0;
  int         transfers = 0;
  int         abandoned = 0;
  bit         busy = 0;
  time        last_end = 0;

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
  end

  // Run one transfer and wait for pready.
  task automatic transfer(input bit is_write, input bit [15:0] address, input bit [31:0] data,
                          output bit [31:0] read_data, output bit error);
    // wait for reset and for a transfer already in progress
    while (busy || !rst_n) @(posedge clk);
    busy = 1;

    // Leave one idle clock after the previous transfer. Verilator can commit two nonblocking
    // writes of one signal in one time step out of order when they come from different calls.
    if (last_end == $time) @(posedge clk);
    phases(is_write, address, data, read_data, error);
    release_bus();
  endtask

  // Drive the setup and access phases of one transfer, leaving psel high at the end.
  task automatic phases(input bit is_write, input bit [15:0] address, input bit [31:0] data,
                        output bit [31:0] read_data, output bit error);
    int wait_clocks;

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
    end while (!pready && wait_clocks < ready_limit && rst_n);
    read_data = prdata;
    error = pslverr;

    // A reset abandons the transfer, so it is dropped without an error.
    if (!rst_n) begin
      $display("apb: %s 0x%04h abandoned by the reset", is_write ? "write" : "read", address);
      abandoned++;
      read_data = '0;
      error = 0;
    end else if (!pready) begin
      $display("ERROR: APB %s 0x%04h: no pready within %0d clocks", is_write ? "write" : "read",
               address, ready_limit);
      errors++;
      error = 1;
    end
    transfers++;
  endtask

  // End the last transfer and free the bus.
  task automatic release_bus();
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    last_end = $time;
    busy = 0;
  endtask

  // Run transfers back to back and wait for pready on each. Every setup phase after the first
  // is driven in the clock right after the previous access completes.
  task automatic transfer_chain(input bit is_write[$], input bit [15:0] address[$],
                                input bit [31:0] data[$], output bit [31:0] read_data[$],
                                output bit error[$], output time ends[$]);
    while (busy || !rst_n) @(posedge clk);
    busy = 1;
    if (last_end == $time) @(posedge clk);
    read_data.delete();
    error.delete();
    ends.delete();
    foreach (address[k]) begin
      bit [31:0] value;
      bit failed;
      phases(is_write[k], address[k], data[k], value, failed);
      read_data.push_back(value);
      error.push_back(failed);
      ends.push_back($time);
      if (!rst_n) break;
    end
    release_bus();
  endtask

  // Write two registers with idle clocks between the transfers, none for a second setup phase
  // in the clock after the first completes. Returns the time at which each completed.
  task automatic write_pair(input bit [15:0] first_address, input bit [31:0] first_data,
                            input bit [15:0] second_address, input bit [31:0] second_data,
                            input int idle_clocks, output time first_end, output time second_end);
    bit [31:0] unused;
    bit error;
    while (busy || !rst_n) @(posedge clk);
    busy = 1;
    if (last_end == $time) @(posedge clk);
    phases(1'b1, first_address, first_data, unused, error);
    first_end = $time;
    note_write(first_address, first_data, error);

    // Drop psel for the idle clocks only, so that psel gets one write in this time step.
    if (idle_clocks > 0) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      repeat (idle_clocks) @(posedge clk);
    end
    phases(1'b1, second_address, second_data, unused, error);
    second_end = $time;
    note_write(second_address, second_data, error);
    release_bus();
  endtask

  // Keep a completed write for the checkers; pslverr counts as an error.
  function automatic void note_write(input bit [15:0] address, input bit [31:0] data,
                                     input bit error);
    if (error) begin
      $display("ERROR: APB write 0x%04h = 0x%08h failed", address, data);
      errors++;
    end
    written[address] = data;
  endfunction

  // Write a register.
  task automatic write(input bit [15:0] address, input bit [31:0] data);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, address, data, unused, error);
    note_write(address, data, error);
  endtask

  // Write a register and read another in the clock right after the write completes, and
  // compare the masked read value. pslverr on either counts as an error. Returns the time at
  // which the write completed.
  task automatic write_then_check(input bit [15:0] write_address, input bit [31:0] data,
                                  input bit [15:0] read_address, input bit [31:0] mask,
                                  input bit [31:0] value, output time write_end);
    bit [31:0] values[$];
    bit failures[$];
    time ends[$];
    transfer_chain('{1'b1, 1'b0}, '{write_address, read_address}, '{data, 32'h0}, values,
                   failures, ends);
    write_end = ends.size() > 0 ? ends[0] : last_end;
    written[write_address] = data;
    if (values.size() < 2) return;
    if (failures[0] || failures[1]) begin
      $display("ERROR: APB write 0x%04h = 0x%08h then read 0x%04h failed", write_address, data,
               read_address);
      errors++;
    end
    if ((values[1] & mask) != value) begin
      $display("ERROR: APB read 0x%04h right after writing 0x%08h to 0x%04h gave 0x%08h, %s",
               read_address, data, write_address, values[1],
               $sformatf("masked 0x%08h, expected 0x%08h", values[1] & mask, value));
      errors++;
    end
  endtask

  // Read a register; pslverr counts as an error.
  task automatic read(input bit [15:0] address, output bit [31:0] data);
    bit error;
    transfer(1'b0, address, 32'h0, data, error);
    if (error) begin
      $display("ERROR: APB read 0x%04h failed", address);
      errors++;
    end
  endtask

  // Write an address outside the map; it must end with pslverr. The write is not recorded.
  task automatic write_unmapped(input bit [15:0] address, input bit [31:0] data);
    bit [31:0] unused;
    bit error;
    int start_abandoned;
    start_abandoned = abandoned;
    transfer(1'b1, address, data, unused, error);
    if (abandoned == start_abandoned && !error) begin
      $display("ERROR: APB write 0x%04h = 0x%08h outside the map ended without pslverr", address,
               data);
      errors++;
    end
  endtask

  // Read an address outside the map; it must end with pslverr and read zero.
  task automatic read_unmapped(input bit [15:0] address);
    bit [31:0] data;
    bit error;
    int start_abandoned;
    start_abandoned = abandoned;
    transfer(1'b0, address, 32'h0, data, error);
    if (abandoned != start_abandoned) return;
    if (!error) begin
      $display("ERROR: APB read 0x%04h outside the map ended without pslverr", address);
      errors++;
    end
    if (data != 32'h0) begin
      $display("ERROR: APB read 0x%04h outside the map gave 0x%08h, expected 0", address, data);
      errors++;
    end
  endtask

  // Read until the masked value matches.
  task automatic poll(input bit [15:0] address, input bit [31:0] mask, input bit [31:0] value);
    bit [31:0] data;
    int start_errors;
    int waited;
    start_errors = errors;
    waited = 0;
    forever begin
      read(address, data);
      if ((data & mask) == value || errors != start_errors) break;
      if (waited > poll_limit) begin
        $display("ERROR: APB poll 0x%04h mask 0x%08h for 0x%08h timed out, last 0x%08h", address,
                 mask, value, data);
        errors++;
        break;
      end
      repeat (poll_interval) @(posedge clk);
      waited += poll_interval + 3;
    end
  endtask

  // Read once and compare the masked value.
  task automatic check(input bit [15:0] address, input bit [31:0] mask, input bit [31:0] value);
    bit [31:0] data;
    read(address, data);
    if ((data & mask) != value) begin
      $display("ERROR: APB read 0x%04h gave 0x%08h, masked 0x%08h, expected 0x%08h", address, data,
               data & mask, value);
      errors++;
    end
  endtask

  // Run one operation given as words: W, P, R, D, WX or RX; returns 0 for anything else.
  task automatic run_op(input string words[$], output bit parsed);
    bit [255:0] address;
    bit [255:0] first;
    bit [255:0] second;
    longint clocks;
    parsed = 0;
    if ((words[0] == "W" || words[0] == "WX") && words.size() == 3) begin
      parsed = parse_hex(words[1], address) > 0 && parse_hex(words[2], first) > 0 &&
        address[255:16] == 0 && first[255:32] == 0;
      if (parsed && words[0] == "W") write(16'(address), 32'(first));
      if (parsed && words[0] == "WX") write_unmapped(16'(address), 32'(first));
    end else if (words[0] == "RX" && words.size() == 2) begin
      parsed = parse_hex(words[1], address) > 0 && address[255:16] == 0;
      if (parsed) read_unmapped(16'(address));
    end else if ((words[0] == "P" || words[0] == "R") && words.size() == 4) begin
      parsed = parse_hex(words[1], address) > 0 && parse_hex(words[2], first) > 0 &&
        parse_hex(words[3], second) > 0 && address[255:16] == 0 && first[255:32] == 0 &&
        second[255:32] == 0;
      if (parsed && words[0] == "P") poll(16'(address), 32'(first), 32'(second));
      if (parsed && words[0] == "R") check(16'(address), 32'(first), 32'(second));
    end else if (words[0] == "D" && words.size() == 2) begin
      parsed = parse_dec(words[1], clocks) && clocks >= 0 && clocks < 64'h8000_0000;
      if (parsed) repeat (int'(clocks)) @(posedge clk);
    end
  endtask

  // Run a file of APB operations; any line that is not an operation is an error.
  task automatic run_file(input string path, output bit ok);
    int fd;
    int number;
    int start_errors;
    string line;
    string words[$];
    ok = 1;
    start_errors = errors;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      ok = 0;
      return;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      bit parsed;
      number++;
      if (is_blank_or_comment(line)) continue;
      split_words(line, words);
      run_op(words, parsed);
      if (!parsed) begin
        $display("ERROR: %s line %0d cannot be parsed: %s", path, number, line);
        ok = 0;
        break;
      end
    end
    $fclose(fd);
    if (errors != start_errors) ok = 0;
    $display("apb: %0d lines of %s done, %0d transfers so far", number, path, transfers);
  endtask

endmodule
