// LDPC decoder pool testbench
module rb_ldpc_tb;
  import rb_tb_pkg::split_words;
  import rb_ldpc_tb_pkg::*;

  `include "rb_ldpc_defs.vh"
  `include "rb_ldpc_regs.vh"

  localparam int MaxErrors = 40;

  logic           clk;
  logic           rst_n;
  longint         cycle;

  // streams
  logic           s_axis_tvalid;
  logic           s_axis_tready;
  logic   [127:0] s_axis_tdata;
  logic           s_axis_tlast;
  logic           m_axis_tvalid;
  logic           m_axis_tready;
  logic   [127:0] m_axis_tdata;
  logic           m_axis_tlast;

  // APB and interrupt
  logic   [ 13:0] paddr;
  logic           psel;
  logic           penable;
  logic           pwrite;
  logic   [ 31:0] pwdata;
  logic   [ 31:0] prdata;
  logic           pready;
  logic           pslverr;
  logic           irq;

  // case and settings
  string          case_dir;
  int             seed;
  int             out_busy = 0;
  int             in_idle = 0;
  longint         out_hold = 0;
  longint         watchdog_clocks = 0;
  int             reset_at = 0;

  // register reads in traffic
  localparam bit [31:0] TableFields = 32'h0001_3F1F;
  int unsigned read_state;
  bit          reads_stop = 0;
  bit          reads_running = 0;
  int          reads_done = 0;
  bit          first_clear_done = 1;
  int          tb_errors = 0;
  bit          finished = 0;
  int          reset_edges = 0;

  // traffic.txt, one operation a line
  string       traffic_trigger      [$];
  longint      traffic_count        [$];
  string       traffic_text         [$];
  int          traffic_done = 0;

  // headers accepted and not yet answered by a status beat
  localparam int QueueDepth = 8;
  bit in_first = 1;
  bit out_first = 1;
  int outstanding = 0;
  int outstanding_peak = 0;

  rb_ldpc #(
      .CORES      (2),
      .QUEUE_DEPTH(QueueDepth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  rb_ldpc_axis_src u_src (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tlast (s_axis_tlast)
  );

  rb_ldpc_axis_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tlast (m_axis_tlast)
  );

  rb_ldpc_apb_master u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic int total_errors();
    return tb_errors + u_src.errors + u_sink.errors + u_apb.errors;
  endfunction

  function automatic void fail(input string text);
    $display("ERROR: tb: clock %0d: %s", cycle, text);
    tb_errors++;
  endfunction

  // End the run with its verdict.
  task automatic finish_run();
    if (finished) return;
    finished = 1;
    $display("tb: errors: testbench %0d, source %0d, sink %0d, APB %0d", tb_errors, u_src.errors,
             u_sink.errors, u_apb.errors);
    $display("tb: %0d packets sent, %0d packets and %0d beats checked, %0d clocks",
             u_src.packets_sent, u_sink.packets_checked, u_sink.beats_checked, cycle);
    if (total_errors() == 0 && u_sink.packets_checked > 0 && u_sink.done()) begin
      $display("PASS rb_ldpc_tb %s", case_dir);
      $finish;
    end else begin
      if (total_errors() == 0) fail("not every expected beat was checked");
      $fatal(1, "FAIL rb_ldpc_tb %s: %0d errors", case_dir, total_errors());
    end
  endtask

  // Read tb.txt; an unknown key or a bad value is an error.
  task automatic load_settings(input string path, output bit ok);
    case_line_t lines[$];
    string words[$];
    ok = read_case_file(path, lines);
    if (!ok) tb_errors++;
    foreach (lines[n]) begin
      longint value;
      bit good;
      split_words(lines[n].text, words);
      good = words.size() == 2 && parse_range(words[1], 0, 64'd1 << 40, value);
      if (good) begin
        case (words[0])
          "out_busy": begin
            good = value <= 99;
            out_busy = int'(value);
          end
          "in_idle": begin
            good = value <= 100;
            in_idle = int'(value);
          end
          "out_hold": out_hold = value;
          "watchdog": watchdog_clocks = value;
          default: good = 0;
        endcase
      end
      if (!good) begin
        fail($sformatf("%s line %0d cannot be parsed: %s", path, lines[n].number, lines[n].text));
        ok = 0;
      end
    end
  endtask

  // Check the ports in reset from its second clock edge, and known control outputs after it. A
  // synchronized reset that starts low from a random initial value has no falling edge in
  // simulation, so the flops behind it take their reset at the first clock edge.
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if (reset_edges > 0 && {s_axis_tready, m_axis_tvalid, pready, irq} !== 4'b0000) begin
        fail($sformatf(
             "in reset: s_axis_tready %b m_axis_tvalid %b pready %b irq %b",
             s_axis_tready,
             m_axis_tvalid,
             pready,
             irq
             ));
      end
      reset_edges++;
    end else if (reset_edges > 0 && $isunknown({s_axis_tready, m_axis_tvalid, pready, irq})) begin
      fail($sformatf(
           "control output unknown: s_axis_tready %b m_axis_tvalid %b pready %b irq %b",
           s_axis_tready,
           m_axis_tvalid,
           pready,
           irq
           ));
    end
  end

  // Count outstanding headers; the order queue bounds them.
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      in_first = 1;
      out_first = 1;
      outstanding = 0;
    end else begin
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
        if (in_first) outstanding++;
        in_first = s_axis_tlast;
      end
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
        if (out_first) outstanding--;
        out_first = m_axis_tlast;
      end
      if (outstanding > outstanding_peak) outstanding_peak = outstanding;
      if (outstanding > QueueDepth || outstanding < 0) begin
        fail($sformatf("%0d headers outstanding, order queue %0d", outstanding, QueueDepth));
      end
    end
  end

  // Stop a hung run or one past the error limit, and report progress.
  always @(posedge clk) begin
    if (watchdog_clocks > 0 && cycle >= watchdog_clocks) begin
      fail($sformatf(
           "watchdog expired: %0d beats sent, %0d of %0d beats checked",
           u_src.beats_sent,
           u_sink.beats_checked,
           u_sink.expected_data.size()
           ));
      finish_run();
    end
    if (total_errors() >= MaxErrors) begin
      $display("ERROR: tb: stopping after %0d errors", total_errors());
      finish_run();
    end
    if (cycle > 0 && cycle % 100000 == 0) begin
      $display("tb: clock %0d, %0d packets sent, %0d checked", cycle, u_src.packets_sent,
               u_sink.packets_checked);
    end
  end

  function automatic int roll(input int limit);
    read_state = rb_tb_pkg::next_random(read_state);
    return int'(read_state % $unsigned(limit));
  endfunction

  // Read registers and written table entries at random while packets flow: reads are always
  // allowed, and a table read takes a core's table port for a clock without changing any result.
  task automatic read_in_traffic();
    bit [13:0] entries[$];
    reads_running = 1;
    foreach (u_apb.table_written[address]) entries.push_back(address);
    while (!first_clear_done && !reads_stop) @(posedge clk);
    while (!reads_stop) begin
      int pick;
      repeat (1 + roll(100)) @(posedge clk);
      if (reads_stop) break;
      pick = roll(4);
      if (pick == 0) u_apb.check(LDPC_REG_ID, LDPC_ID_VALUE, 32'hFFFF_FFFF);
      else if (pick == 1) u_apb.check(LDPC_REG_STATUS, 32'h0, 32'h0);
      else if (pick == 2) u_apb.check(LDPC_REG_PROF_BUSY, 32'h0, 32'h0);
      else if (entries.size() > 0) begin
        bit [13:0] address;
        bit [31:0] data;
        bit error;

        // Compare after the read, because traffic.txt may rewrite the entry while this read waits.
        address = entries[roll(entries.size())];
        u_apb.transfer(1'b0, address, 32'h0, data, error);
        if (error || ((data ^ u_apb.table_written[address]) & TableFields) != 0) begin
          fail($sformatf(
               "table read 0x%04h gave 0x%08h pslverr %b, written 0x%08h",
               address,
               data,
               error,
               u_apb.table_written[address]
               ));
        end
      end
      reads_done++;
    end
    reads_running = 0;
  endtask

  task automatic stop_reads();
    reads_stop = 1;
    while (reads_running) @(posedge clk);
    reads_stop = 0;
  endtask

  // irq must equal the OR of the enabled causes.
  task automatic check_irq();
    bit [31:0] causes;
    bit [31:0] enables;
    bit error;
    u_apb.transfer(1'b0, LDPC_REG_IRQ_STATUS, 32'h0, causes, error);
    if (error) fail("IRQ_STATUS read failed");
    u_apb.transfer(1'b0, LDPC_REG_IRQ_ENABLE, 32'h0, enables, error);
    if (error) fail("IRQ_ENABLE read failed");
    @(posedge clk);
    if (irq !== |(causes[LDPC_IRQ_W-1:0] & enables[LDPC_IRQ_W-1:0])) begin
      fail($sformatf("irq %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", irq, causes, enables));
    end
    $display("tb: IRQ_STATUS 0x%08h, IRQ_ENABLE 0x%08h, irq %b", causes, enables, irq);
  endtask

  // Write STAT_CLEAR so that it completes in the clock in which the first header beat is taken,
  // where the clear goes first and STAT_PKT_IN counts the header. A first write measures the
  // write's clocks. If tready holds the header, the clear comes earlier, which changes no count.
  task automatic clear_with_first_header();
    int clocks;
    u_apb.write(LDPC_REG_STAT_CLEAR, 32'h1, 1'b0);
    clocks = u_apb.last_wait;
    repeat (2) @(posedge clk);
    fork
      begin
        u_apb.write(LDPC_REG_STAT_CLEAR, 32'h1, 1'b0);
        first_clear_done = 1;
      end
      begin
        repeat (clocks) @(posedge clk);
        u_src.play();
      end
    join
  endtask

  // Read traffic.txt if the case has one: <trigger> <count> <operation>.
  task automatic load_traffic(input string path, output bit ok);
    case_line_t lines[$];
    string words[$];
    int fd;
    ok = 1;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    $fclose(fd);
    ok = read_case_file(path, lines);
    if (!ok) tb_errors++;
    foreach (lines[n]) begin
      longint count;
      bit good;
      split_words(lines[n].text, words);
      good = words.size() >= 3 && parse_range(words[1], 0, 64'd1 << 30, count) &&
          (words[0] == "header" || words[0] == "status" || words[0] == "clock");
      if (good && words[2] == "HOLD") good = words.size() == 4;
      if (!good) begin
        fail($sformatf("%s line %0d cannot be parsed: %s", path, lines[n].number, lines[n].text));
        ok = 0;
        break;
      end
      traffic_trigger.push_back(words[0]);
      traffic_count.push_back(count);
      traffic_text.push_back(lines[n].text);
    end
    $display("tb: %0d traffic operations from %s", traffic_trigger.size(), path);
  endtask

  // Hold the input at the next header that an operation waits for.
  function automatic void limit_headers(input int from);
    u_src.header_limit = 32'h7FFF_FFFF;
    for (int n = traffic_trigger.size() - 1; n >= from; n--) begin
      if (traffic_trigger[n] == "header") u_src.header_limit = int'(traffic_count[n]);
    end
  endfunction

  // Run traffic.txt: each operation after the previous one, once its trigger is met.
  task automatic run_traffic();
    string words[$];
    while (!u_src.playing) @(posedge clk);
    for (int n = 0; n < traffic_trigger.size(); n++) begin
      bit parsed;
      limit_headers(n);
      if (traffic_trigger[n] == "header") begin
        while (longint'(u_src.packets_sent) < traffic_count[n]) @(posedge clk);
      end else if (traffic_trigger[n] == "status") begin
        while (longint'(u_sink.packets_checked) < traffic_count[n]) @(posedge clk);
      end else begin
        for (longint clock = 0; clock < traffic_count[n]; clock++) @(posedge clk);
      end
      split_words(traffic_text[n], words);
      words = words[2:$];
      if (words[0] == "HOLD") begin
        longint clocks;
        parsed = parse_range(words[1], 0, 64'd1 << 40, clocks);
        u_sink.hold_from = u_sink.clock;
        u_sink.hold_clocks = clocks;
      end else begin
        u_apb.run_op(words, parsed);
      end
      if (!parsed) fail($sformatf("traffic operation cannot be run: %s", traffic_text[n]));
      $display("tb: clock %0d, traffic: %s", cycle, traffic_text[n]);
      traffic_done++;
    end
    u_src.header_limit = 32'h7FFF_FFFF;
  endtask

  // Release reset between clock edges and start the register setup in the first clock.
  task automatic release_and_set_up();
    bit ok;
    repeat (ResetClocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("tb: reset released at clock %0d", cycle);
    u_apb.run_file({case_dir, "/apb.txt"}, ok);
    if (!ok) fail("apb.txt failed");
    $display("tb: register setup done at clock %0d", cycle);
  endtask

  // Main sequence
  initial begin
    bit ok;
    bit all_ok;

    // Give the reset a falling edge before the first clock edge.
    rst_n = 1'b1;
    #(HalfPeriodPs / 2) rst_n = 1'b0;

    // Read the plusargs and the case.
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=<folder>");
      finish_run();
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("reset_at=%d", reset_at));
    if (reset_at < 0 || reset_at > 99) begin
      fail("+reset_at must be a percentage of the input beats below 100");
      finish_run();
    end
    all_ok = 1;
    load_settings({case_dir, "/tb.txt"}, ok);
    all_ok &= ok;
    u_src.load({case_dir, "/in.txt"}, ok);
    all_ok &= ok;
    u_sink.load({case_dir, "/out.txt"}, ok);
    all_ok &= ok;
    load_traffic({case_dir, "/traffic.txt"}, ok);
    all_ok &= ok;
    if (!all_ok) begin
      fail("the case cannot be loaded");
      finish_run();
    end
    u_src.random_state = $unsigned(seed) * 32'd2654435761 + 32'd1;
    u_sink.random_state = $unsigned(seed) * 32'd2246822519 + 32'd2;
    read_state = $unsigned(seed) * 32'd3266489917 + 32'd3;
    u_src.idle_percent = in_idle;
    u_sink.busy_percent = out_busy;
    u_sink.hold_clocks = out_hold;
    if (watchdog_clocks == 0) begin
      watchdog_clocks = 200000 + out_hold + 2000 * longint'(u_src.beat_data.size());
    end
    watchdog_clocks = watchdog_clocks * (100 + longint'(reset_at)) / 100;
    $display(
        "tb: case %s, seed %0d, out_busy %0d%%, in_idle %0d%%, out_hold %0d, reset at %0d%%, watchdog %0d clocks",
        case_dir, seed, out_busy, in_idle, out_hold, reset_at, watchdog_clocks);

    release_and_set_up();

    // With +reset_at, play part of the input, reset the pool in traffic and start again. The
    // output seen before the reset must be a prefix of the expected output.
    if (reset_at > 0) begin
      int reset_beats;
      reset_beats = u_src.beat_data.size() * reset_at / 100;
      u_sink.hold_from = u_sink.clock;
      u_sink.enabled = 1;
      fork
        u_src.play();
        read_in_traffic();
      join_none
      do @(posedge clk); while (u_src.beats_sent < reset_beats && u_src.playing);
      stop_reads();
      @(negedge clk);
      rst_n = 1'b0;
      u_src.stop_request = 1;
      $display("tb: reset in traffic at clock %0d after %0d input beats, %0d output beats checked",
               cycle, u_src.beats_sent, u_sink.beats_checked);
      while (u_src.playing) @(posedge clk);
      u_src.stop_request = 0;
      u_sink.restart();
      u_apb.after_reset = 1;
      release_and_set_up();
    end

    // Play the input while the sink checks the output.
    u_sink.hold_from = u_sink.clock;
    u_sink.enabled   = 1;
    first_clear_done = 0;
    limit_headers(0);
    fork
      clear_with_first_header();
      read_in_traffic();
      run_traffic();
      begin
        while (!u_sink.done()) @(posedge clk);
        stop_reads();
      end
    join
    $display("tb: last output beat checked at clock %0d, %0d register reads in traffic", cycle,
             reads_done);
    $display("tb: %0d of %0d traffic operations run, at most %0d headers outstanding",
             traffic_done, traffic_trigger.size(), outstanding_peak);

    // Wait for an idle pool, then run the final checks.
    u_apb.poll(LDPC_REG_STATUS, 32'h1 << LDPC_STATUS_IDLE, 32'h1 << LDPC_STATUS_IDLE);
    $display("tb: pool idle at clock %0d", cycle);
    u_apb.run_file({case_dir, "/final.txt"}, ok);
    if (!ok) fail("final.txt failed");
    check_irq();
    repeat (16) @(posedge clk);
    finish_run();
  end

endmodule
