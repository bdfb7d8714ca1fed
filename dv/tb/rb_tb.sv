// Runner-BDM top-level testbench
module rb_tb;
  import rb_tb_pkg::*;

  `include "rb_regs.vh"

  localparam int HalfPeriodPs = 1389;
  localparam int ResetClocks = 20;

  // clock, reset and station time
  logic                    clk;
  logic                    rst_n;
  longint                  cycle;
  longint unsigned         time_base;
  logic            [ 63:0] station_time;

  // lanes
  logic                    s0_axis_tvalid;
  logic                    s0_axis_tready;
  logic            [ 31:0] s0_axis_tdata;
  logic            [  7:0] s0_axis_tuser;
  logic                    s1_axis_tvalid;
  logic                    s1_axis_tready;
  logic            [ 31:0] s1_axis_tdata;
  logic            [  7:0] s1_axis_tuser;

  // APB
  logic            [ 15:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic            [ 31:0] pwdata;
  logic            [ 31:0] prdata;
  logic                    pready;
  logic                    pslverr;

  // AXI4 write channels
  logic            [  3:0] m_axi_awid;
  logic            [ 39:0] m_axi_awaddr;
  logic            [  7:0] m_axi_awlen;
  logic            [  2:0] m_axi_awsize;
  logic            [  1:0] m_axi_awburst;
  logic            [  3:0] m_axi_awcache;
  logic            [  2:0] m_axi_awprot;
  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic            [127:0] m_axi_wdata;
  logic            [ 15:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic            [  3:0] m_axi_bid;
  logic            [  1:0] m_axi_bresp;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic                    irq;

  // case parameters
  string                   case_dir;
  int                      seed;
  bit                      exact;
  int                      backpressure;
  real                     latency_us;
  bit              [ 39:0] ring_base;
  int                      ring_size;
  int                      tail_clocks;
  int                      gaps;
  int                      b_latency;
  int                      b_jitter;
  int                      axi_error;
  real                     min_found;
  int                      poll_clocks;
  longint                  watchdog_clocks;
  int                      max_errors;
  longint                  reset_line;
  bit                      ring_software_running;
  longint                  records;
  longint                  case_seed;
  int                      tb_errors;
  bit                      ring_software_stop;
  int                      ring_cons;
  int                      irq_seen = 0;
  bit                      finished;
  int                      incomplete_counters[$];
  int                      min_incomplete;
  int                      early_samples;
  int                      dump_channel;
  longint                  release_clock;
  bit                      draining;
  longint                  hold_until;
  bit                      error_checked;
  bit                      has_restart;
  int                      groups_running;
  longint                  min_full_clocks;
  longint                  full_clocks;
  int                      largest_burst;

  // timed actions: lane 0 line and the operation's words
  typedef struct {
    longint line;
    string  words[$];
    int     file_line;
  } action_t;
  action_t                 actions[$];

  rb_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_axis_tvalid(s0_axis_tvalid),
      .s0_axis_tready(s0_axis_tready),
      .s0_axis_tdata (s0_axis_tdata),
      .s0_axis_tuser (s0_axis_tuser),
      .s1_axis_tvalid(s1_axis_tvalid),
      .s1_axis_tready(s1_axis_tready),
      .s1_axis_tdata (s1_axis_tdata),
      .s1_axis_tuser (s1_axis_tuser),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .station_time  (station_time),
      .irq           (irq)
  );

  rb_axis_src #(
      .LANE(0)
  ) u_lane0 (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s0_axis_tvalid),
      .tready(s0_axis_tready),
      .tdata (s0_axis_tdata),
      .tuser (s0_axis_tuser)
  );

  rb_axis_src #(
      .LANE(1)
  ) u_lane1 (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s1_axis_tvalid),
      .tready(s1_axis_tready),
      .tdata (s1_axis_tdata),
      .tuser (s1_axis_tuser)
  );

  rb_apb_master u_apb (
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

  rb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready)
  );

  rb_ring_chk u_chk ();

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  assign station_time = time_base + $unsigned(cycle);

  // Look up a lane line for the record checker.
  function automatic bit line_has_channel(input int lane, input longint line, input int channel);
    if (lane == 0) begin
      return line >= 0 && line < u_lane0.line_count() && u_lane0.line_valid[line]
          && int'(u_lane0.line_channel[line]) == channel;
    end
    return line >= 0 && line < u_lane1.line_count() && u_lane1.line_valid[line]
        && int'(u_lane1.line_channel[line]) == channel;
  endfunction

  function automatic longint line_accept(input int lane, input longint line);
    if (lane == 0)
      return (line >= 0 && line < u_lane0.line_count()) ? u_lane0.accept_clock[line] : -1;
    return (line >= 0 && line < u_lane1.line_count()) ? u_lane1.accept_clock[line] : -1;
  endfunction

  // Sum the errors of every part of the testbench.
  function automatic int total_errors();
    return tb_errors + u_lane0.errors + u_lane1.errors + u_apb.errors + u_mem.errors + u_chk.errors;
  endfunction

  function automatic void tb_fail(input string text);
    $display("ERROR: tb: %s", text);
    tb_errors++;
  endfunction

  // End the run with its verdict.
  task automatic finish_run();
    if (finished) return;
    finished = 1;
    if (total_errors() == 0) begin
      $display("PASS rb_tb %s", case_dir);
      $finish;
    end else begin
      $fatal(1, "FAIL rb_tb %s: %0d errors", case_dir, total_errors());
    end
  endtask

  // Read params.txt; every key must be known and the required ones present.
  task automatic load_params(input string path, output bit ok);
    int fd;
    int number;
    string line;
    string words[$];
    string required[$];
    bit have[string];
    ok = 1;
    required = '{"exact", "backpressure", "latency_us", "ring_base", "ring_size", "tail_clocks"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      ok = 0;
      return;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      longint value;
      bit [255:0] wide;
      bit parsed;
      number++;
      if (is_blank_or_comment(line)) continue;
      split_words(line, words);
      parsed = (words.size() == 2);
      if (parsed) begin
        case (words[0])
          "ring_base": begin
            parsed = parse_hex(words[1], wide) > 0 && wide[255:40] == 0 && wide[5:0] == 0;
            ring_base = 40'(wide);
          end
          "incomplete_counters": begin
            string item;
            item = "";
            parsed = words[1].len() > 0;
            for (int i = 0; i <= words[1].len(); i++) begin
              if (i == words[1].len() || words[1].getc(i) == ",") begin
                longint k;
                parsed &= parse_dec(item, k) && k >= 0 && k <= 9;
                if (parsed) incomplete_counters.push_back(int'(k));
                item = "";
              end else begin
                item = {item, string'(words[1].getc(i))};
              end
            end
          end
          "latency_us", "min_found": begin
            parsed = parse_real(words[1]) && words[1].atoreal() > 0.0;
            if (words[0] == "latency_us") latency_us = words[1].atoreal();
            else min_found = words[1].atoreal();
          end
          default: begin
            parsed = parse_dec(words[1], value) && value >= 0;
            case (words[0])
              "exact": begin
                parsed &= value <= 1;
                exact = value[0];
              end
              "backpressure": begin
                parsed &= value <= 99;
                backpressure = int'(value);
              end
              "ring_size": begin
                parsed &= value >= 2 && value <= 65535;
                ring_size = int'(value);
              end
              "tail_clocks": begin
                parsed &= value < 64'h4000_0000;
                tail_clocks = int'(value);
              end
              "gaps": begin
                parsed &= value <= 90;
                gaps = int'(value);
              end
              "b_latency": b_latency = int'(value);
              "b_jitter": b_jitter = int'(value);
              "axi_error": axi_error = int'(value);
              "poll_clocks": begin
                parsed &= value >= 1;
                poll_clocks = int'(value);
              end
              "watchdog_clocks": watchdog_clocks = value;
              "min_incomplete": min_incomplete = int'(value);
              "min_full_clocks": min_full_clocks = value;
              "early_samples": early_samples = int'(value);
              "dump_channel": begin
                parsed &= value < 64;
                dump_channel = int'(value);
              end
              "records": records = value;
              "reset_line": reset_line = value;
              "seed": case_seed = value;
              default: parsed = 0;
            endcase
          end
        endcase
      end
      if (!parsed || have.exists(words[0])) begin
        tb_fail($sformatf("%s line %0d cannot be parsed: %s", path, number, line));
        ok = 0;
        break;
      end
      have[words[0]] = 1;
    end
    $fclose(fd);
    foreach (required[k]) begin
      if (ok && !have.exists(required[k])) begin
        tb_fail($sformatf("%s has no %s", path, required[k]));
        ok = 0;
      end
    end
    if (ok && !exact && !have.exists("min_found")) begin
      tb_fail($sformatf("%s has exact 0 but no min_found", path));
      ok = 0;
    end
  endtask

  // Accept a plain decimal number with an optional fraction.
  function automatic bit parse_real(input string word);
    int dots;
    dots = 0;
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte c;
      c = word.getc(i);
      if (c == ".") dots++;
      else if (c < "0" || c > "9") return 0;
    end
    return dots <= 1 && word != ".";
  endfunction

  // Take the CRC settings from the register writes, with their reset values.
  function automatic crc_cfg_t crc_settings();
    crc_cfg_t cfg;
    bit [31:0] config_word;
    cfg.degree = 24;
    cfg.reflect = 0;
    cfg.poly = RB_CRC_POLY_RESET;
    cfg.init = 32'h0;
    cfg.xorout = 32'h0;
    if (u_apb.written.exists(RB_REG_CRC_POLY)) cfg.poly = u_apb.written[RB_REG_CRC_POLY];
    if (u_apb.written.exists(RB_REG_CRC_INIT)) cfg.init = u_apb.written[RB_REG_CRC_INIT];
    if (u_apb.written.exists(RB_REG_CRC_XOROUT)) cfg.xorout = u_apb.written[RB_REG_CRC_XOROUT];
    if (u_apb.written.exists(RB_REG_CRC_CFG)) begin
      config_word = u_apb.written[RB_REG_CRC_CFG];
      if (config_word[5:0] >= 8 && config_word[5:0] <= 32) cfg.degree = int'(config_word[5:0]);
      cfg.reflect = config_word[RB_CRC_REFLECT_BIT];
    end
    return cfg;
  endfunction

  // Check that setup.txt programmed the ring that params.txt describes.
  function automatic void check_ring_setup();
    bit [39:0] base;
    base = {
      u_apb.written.exists(RB_REG_RING_BASE_HI) ? u_apb.written[RB_REG_RING_BASE_HI][7:0] : 8'h0,
      u_apb.written.exists(RB_REG_RING_BASE_LO) ? u_apb.written[RB_REG_RING_BASE_LO] : 32'h0
    };
    base[5:0] = 6'h0;
    if (base != ring_base) begin
      tb_fail($sformatf(
              "setup.txt programs ring base 0x%010h, params.txt says 0x%010h", base, ring_base));
    end
    if (!u_apb.written.exists(
            RB_REG_RING_SIZE
        ) || int'(u_apb.written[RB_REG_RING_SIZE][15:0]) != ring_size) begin
      tb_fail($sformatf("setup.txt does not program the ring size %0d of params.txt", ring_size));
    end
  endfunction

  // Read the published records like software and hand the slots back. One drain runs at a time.
  task automatic drain_ring();
    while (draining) @(posedge clk);
    draining = 1;
    drain_ring_locked();
    draining = 0;
  endtask

  task automatic drain_ring_locked();
    bit [31:0] prod;
    int slots[$];
    u_apb.read(RB_REG_RING_PROD, prod);
    if (int'(prod[15:0]) >= ring_size || prod[31:16] != 0) begin
      tb_fail($sformatf("RING_PROD 0x%08h outside a ring of %0d slots", prod, ring_size));
      return;
    end
    while (ring_cons != int'(prod[15:0])) begin
      bit [39:0] address;
      address = ring_base + 40'(64 * ring_cons);
      if (!u_mem.has_record(address)) begin
        tb_fail($sformatf("slot %0d is published but no write to it completed", ring_cons));
      end else begin
        u_chk.check_record(u_mem.records[address], ring_cons, u_mem.response_clock[address]);
      end
      slots.push_back(ring_cons);
      ring_cons = (ring_cons + 1) % ring_size;
    end
    if (slots.size() > 0) begin
      u_apb.write(RB_REG_RING_CONS, $unsigned(ring_cons));
      foreach (slots[k]) u_mem.consume(slots[k]);
    end
  endtask

  // While software holds the consumer index, count the clocks in which the ring has no room
  // for the largest burst of the case.
  task automatic measure_full();
    bit [31:0] prod;
    bit [31:0] reserved;
    int unread;
    u_apb.read(RB_REG_RING_PROD, prod);
    u_apb.read(RB_REG_RING_RSVD, reserved);
    if (prod[31:16] != 0 || reserved[31:16] != 0) begin
      tb_fail($sformatf("RING_PROD 0x%08h or RING_RSVD 0x%08h has upper bits set", prod, reserved));
    end
    unread = (int'(prod[15:0]) - ring_cons + ring_size) % ring_size;
    if (ring_size - 1 - unread - int'(reserved[15:0]) < largest_burst) begin
      full_clocks += longint'(poll_clocks);
    end
  endtask

  task automatic ring_software();
    ring_software_running = 1;
    while (!ring_software_stop) begin
      repeat (poll_clocks) @(posedge clk);
      if (!ring_software_stop && cycle >= hold_until) drain_ring();
      else if (!ring_software_stop) measure_full();
    end
    ring_software_running = 0;
  endtask

  // Stop the software loop and wait for its last access to end.
  task automatic stop_ring_software();
    ring_software_stop = 1;
    while (ring_software_running || u_apb.busy) @(posedge clk);
  endtask

  // Play both lanes; on the first of two passes, reset the block at a chosen line.
  task automatic play_lanes(input bit reset_pass);
    fork
      u_lane0.play();
      u_lane1.play();
      run_actions();
      if (reset_pass) begin
        while (longint'(u_lane0.lines_done) < reset_line) @(posedge clk);
        u_lane0.stop_request = 1;
        u_lane1.stop_request = 1;
      end
    join
  endtask

  // Read actions.txt: "<lane 0 line> <operation>" in line order.
  task automatic load_actions(input string path, output bit ok);
    int fd;
    int number;
    string line;
    ok = 1;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      action_t action;
      longint value;
      string words[$];
      bit parsed;
      number++;
      if (is_blank_or_comment(line)) continue;
      split_words(line, words);
      parsed = words.size() >= 2 && parse_dec(words[0], value) && value >= 0
          && (actions.size() == 0 || value >= actions[$].line);
      if (parsed) begin
        action.line = value;
        action.file_line = number;
        for (int k = 1; k < words.size(); k++) action.words.push_back(words[k]);
        case (words[1])
          "W", "P", "R", "D": parsed = 1;
          "S": parsed = words.size() == 2;
          "E", "H", "A":
          parsed = words.size() == 3 && parse_dec(words[2], value) && value >= 0
              && (words[1] != "E" || value < 64);
          default: parsed = 0;
        endcase
        if (words[1] == "S") has_restart = 1;
      end
      if (!parsed) begin
        tb_fail($sformatf("%s line %0d cannot be parsed: %s", path, number, line));
        ok = 0;
        break;
      end
      actions.push_back(action);
    end
    $fclose(fd);
    $display("tb: %0d actions from %s", actions.size(), path);
  endtask

  // Run the actions of one lane 0 line in order. Groups of different lines run concurrently,
  // so that a long poll does not delay a later group.
  task automatic run_group(input int first, input int last);
    for (int n = first; n <= last; n++) begin
      longint value;
      bit parsed;
      $display("tb: action at lane 0 line %0d, clock %0d: %s", u_lane0.lines_done, cycle,
               actions[n].words[0]);
      case (actions[n].words[0])
        "E": begin
          void'(parse_dec(actions[n].words[1], value));
          repeat (64) @(posedge clk);
          drain_ring();
          u_chk.end_enable(int'(value));
        end
        "S": restart_ring();
        "H": begin
          void'(parse_dec(actions[n].words[1], value));
          hold_until = cycle + value;
          $display("tb: software holds the consumer index until clock %0d", hold_until);
        end
        "A": begin
          void'(parse_dec(actions[n].words[1], value));
          u_mem.stall_until = cycle + value;
          $display("tb: write channels not ready until clock %0d", u_mem.stall_until);
        end
        default: begin
          u_apb.run_op(actions[n].words, parsed);
          if (!parsed) tb_fail($sformatf("actions.txt line %0d cannot be run", actions[n].file_line));
        end
      endcase
    end
    groups_running--;
  endtask

  // Start each group of actions when lane 0 has reached its line, then wait for all.
  task automatic run_actions();
    int first;
    first = 0;
    while (first < actions.size()) begin
      int last;
      last = first;
      while (last + 1 < actions.size() && actions[last+1].line == actions[first].line) last++;
      while (longint'(u_lane0.lines_done) < actions[first].line && !u_lane0.stop_request
             && longint'(u_lane0.lines_done) < u_lane0.line_count()) begin
        @(posedge clk);
      end
      if (u_lane0.stop_request) break;
      groups_running++;
      fork
        automatic int group_first = first;
        automatic int group_last = last;
        run_group(group_first, group_last);
      join_none
      first = last + 1;
    end
    while (groups_running > 0) @(posedge clk);
  endtask

  // Stop the ring by its enable bit, or after the injected error, and start it again as
  // software must: disable, wait for idle, reprogram, enable.
  task automatic restart_ring();
    bit [31:0] value;
    while (draining) @(posedge clk);
    draining = 1;
    if (axi_error >= 0 && !error_checked) begin
      $display("tb: restart waits for the error stop");
      u_apb.poll(RB_REG_STATUS, 32'h4, 32'h4);
      u_apb.poll(RB_REG_STATUS, 32'h2, 32'h2);
      drain_ring_locked();
      check_error_stop();
      error_checked = 1;
    end
    u_apb.write(RB_REG_RING_CTRL, 32'h0);
    u_apb.poll(RB_REG_STATUS, 32'h2, 32'h2);
    drain_ring_locked();
    u_apb.check(RB_REG_RING_RSVD, 32'hFFFF, 32'h0);
    $display("tb: ring idle at clock %0d, %0d writes issued, %0d completed", cycle,
             u_mem.writes_issued, u_mem.writes_done);
    u_chk.ring_restart(u_mem.writes_issued);
    u_mem.restart();
    ring_cons = 0;
    u_apb.write(RB_REG_RING_BASE_LO, 32'(ring_base) & 32'hFFFF_FFC0);
    u_apb.write(RB_REG_RING_BASE_HI, {24'h0, ring_base[39:32]});
    u_apb.write(RB_REG_RING_SIZE, $unsigned(ring_size));
    u_apb.write(RB_REG_RING_CTRL, 32'h1);
    u_apb.check(RB_REG_RING_PROD, 32'hFFFF_FFFF, 32'h0);
    u_apb.check(RB_REG_RING_CONS, 32'hFFFF_FFFF, 32'h0);
    u_apb.check(RB_REG_RING_FAIL, 32'hFFFF_FFFF, 32'h0);
    u_apb.read(RB_REG_STATUS, value);
    if (value[2]) tb_fail($sformatf("STATUS 0x%08h still shows the ring stopped", value));
    $display("tb: ring restarted at clock %0d", cycle);
    draining = 0;
  endtask

  // Compare the statistics counters named by incomplete_counters with the bursts that did not
  // deliver every record, channel by channel.
  task automatic check_incomplete();
    int total;
    bit [31:0] causes;
    total = 0;
    for (int c = 0; c < 64; c++) begin
      int count;
      if (!u_chk.has_channel(c)) continue;
      count = u_chk.incomplete(c);
      total += count;
      foreach (incomplete_counters[k]) begin
        bit [31:0] value;
        u_apb.read(16'(int'(RB_REG_ST_BASE) + RB_REG_ST_STRIDE * c + 4 * incomplete_counters[k]),
                   value);
        if (value != $unsigned(count)) begin
          tb_fail($sformatf(
                  "channel %0d counter %0d is %0d, but %0d bursts did not deliver every record",
                  c,
                  incomplete_counters[k],
                  value,
                  count
                  ));
        end
      end
    end
    $display("tb: %0d bursts did not deliver every record", total);
    if (total < min_incomplete) begin
      tb_fail($sformatf("%0d bursts did not deliver every record, the case needs %0d", total,
                        min_incomplete));
    end
    u_apb.read(RB_REG_IRQ_STATUS, causes);
    foreach (incomplete_counters[k]) begin
      int cause;
      cause = incomplete_counters[k] == 6 ? 4 : incomplete_counters[k] == 8 ? 3 : -1;
      if (cause >= 0 && causes[cause] != (total > 0)) begin
        tb_fail($sformatf("IRQ_STATUS 0x%08h with %0d bursts cut short", causes, total));
      end
    end
  endtask

  // Present early samples on both lanes from the first clock after the release.
  task automatic play_early();
    if (early_samples == 0) return;
    fork
      u_lane0.play_early(early_samples);
      u_lane1.play_early(early_samples);
    join
    if (u_lane0.early_first_accept < 0 || u_lane0.early_first_accept - release_clock > 640) begin
      tb_fail($sformatf("first lane sample accepted at clock %0d, reset released at %0d",
                        u_lane0.early_first_accept, release_clock));
    end
    $display("tb: first lane samples accepted %0d and %0d clocks after the release",
             u_lane0.early_first_accept - release_clock,
             u_lane1.early_first_accept - release_clock);
  endtask

  // After an injected error response, check the state that software sees.
  task automatic check_error_stop();
    bit [31:0] status;
    bit [31:0] prod;
    bit [31:0] fail_word;
    bit [31:0] axi_errors;
    if (u_mem.error_response_at < 0) begin
      tb_fail($sformatf("write %0d, chosen for an error response, was never answered", axi_error));
      return;
    end
    u_apb.read(RB_REG_STATUS, status);
    u_apb.read(RB_REG_RING_PROD, prod);
    u_apb.read(RB_REG_RING_FAIL, fail_word);
    u_apb.read(RB_REG_AXI_ERR, axi_errors);
    if (!status[2] || !status[1])
      tb_fail($sformatf("STATUS 0x%08h after an error response", status));
    if (prod != $unsigned(u_mem.failed_slot)) begin
      tb_fail($sformatf("RING_PROD 0x%08h, failed slot %0d", prod, u_mem.failed_slot));
    end
    if (int'(fail_word[15:0]) != u_mem.failed_slot || int'(fail_word[31:16]) != u_mem.later_okay)
    begin
      tb_fail($sformatf(
              "RING_FAIL 0x%08h, expected slot %0d and %0d later writes",
              fail_word,
              u_mem.failed_slot,
              u_mem.later_okay
              ));
    end
    if (axi_errors != 1) tb_fail($sformatf("AXI_ERR %0d after one error response", axi_errors));
  endtask

  // Check the CRC routine against values from zlib and from a GF(2) division.
  task automatic self_test();
    message_t message;
    crc_cfg_t cfg;
    for (int k = 0; k < 32; k++) message[255-8*k-:8] = 8'(k * 37 + 5);
    cfg.degree = 32;
    cfg.poly = 32'h04C1_1DB7;
    cfg.init = 32'hFFFF_FFFF;
    cfg.xorout = 32'hFFFF_FFFF;
    cfg.reflect = 1;
    if (crc_check_value(message, cfg) != 32'h39A0_5D5A) tb_fail("CRC-32 self test");
    cfg.degree = 24;
    cfg.poly = RB_CRC_POLY_RESET;
    cfg.init = 32'h0;
    cfg.xorout = 32'h0;
    cfg.reflect = 0;
    if (crc_check_value(message, cfg) != 32'h00F5_8A4C) tb_fail("CRC-24 self test");
  endtask

  // Stop a hung run and a run with too many errors.
  always @(posedge clk) begin
    if (watchdog_clocks > 0 && cycle >= watchdog_clocks) begin
      $display("ERROR: tb: watchdog expired at clock %0d", cycle);
      tb_errors++;
      finish_run();
    end
    if (total_errors() > max_errors) begin
      $display("ERROR: tb: stopping after %0d errors", total_errors());
      finish_run();
    end
  end

  // Report progress now and then.
  always @(posedge clk) begin
    if (cycle > 0 && cycle % 100000 == 0) begin
      $display("tb: clock %0d, lane lines %0d and %0d, %0d records checked", cycle,
               u_lane0.lines_done, u_lane1.lines_done, u_chk.records);
    end
  end

  // Count interrupt assertions for the report.
  always @(posedge irq) irq_seen++;

  // Main sequence
  initial begin
    bit ok;
    bit all_ok;
    string path;
    int fd;

    tb_errors = 0;
    finished = 0;
    ring_cons = 0;
    ring_software_stop = 0;
    exact = 1;
    gaps = 0;
    b_latency = 2;
    b_jitter = 6;
    axi_error = -1;
    min_found = 0.0;
    poll_clocks = 200;
    watchdog_clocks = 0;
    max_errors = 20;
    records = -1;
    reset_line = -1;
    ring_software_running = 0;
    case_seed = -1;
    min_incomplete = 0;
    early_samples = 0;
    dump_channel = -1;
    draining = 0;
    hold_until = 0;
    error_checked = 0;
    has_restart = 0;
    groups_running = 0;
    min_full_clocks = 0;
    full_clocks = 0;

    // Give the reset a falling edge before the first clock edge.
    rst_n = 1'b1;
    #(HalfPeriodPs / 2) rst_n = 1'b0;
    self_test();

    // Read the plusargs.
    if (!$value$plusargs("case=%s", case_dir)) begin
      tb_fail("no +case=<folder>");
      finish_run();
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_errors=%d", max_errors));
    $display("tb: case %s, seed %0d", case_dir, seed);

    // Load the case files.
    all_ok = 1;
    load_params({case_dir, "/params.txt"}, ok);
    all_ok &= ok;
    void'($value$plusargs("gaps=%d", gaps));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("watchdog=%d", watchdog_clocks));
    void'($value$plusargs("b_latency=%d", b_latency));
    void'($value$plusargs("b_jitter=%d", b_jitter));
    void'($value$plusargs("axi_error=%d", axi_error));
    u_lane0.load({case_dir, "/lane0.txt"}, ok);
    all_ok &= ok;
    u_lane1.load({case_dir, "/lane1.txt"}, ok);
    all_ok &= ok;
    u_chk.load({case_dir, "/expected.txt"}, ok);
    all_ok &= ok;
    load_actions({case_dir, "/actions.txt"}, ok);
    all_ok &= ok;
    if (all_ok) begin
      u_chk.check_lines(ok);
      all_ok &= ok;
    end
    if (all_ok && reset_line >= u_lane0.line_count()) begin
      tb_fail($sformatf("reset_line %0d is past the end of lane 0", reset_line));
      all_ok = 0;
    end
    if (all_ok && records >= 0 && records != longint'(u_chk.expected_all.size())) begin
      tb_fail($sformatf(
              "params.txt promises %0d records, expected.txt lists %0d",
              records,
              u_chk.expected_all.size()
              ));
      all_ok = 0;
    end
    if (!all_ok) begin
      tb_fail("the case cannot be loaded");
      finish_run();
    end

    // Set up the models from the parameters and the seed.
    u_lane0.random_state = $unsigned(seed) * 32'd2654435761 + 32'd1;
    u_lane1.random_state = $unsigned(seed) * 32'd2246822519 + 32'd2;
    u_mem.random_state = $unsigned(seed) * 32'd3266489917 + 32'd3;
    u_lane0.gap_percent = gaps;
    u_lane1.gap_percent = gaps;
    u_mem.aw_backpressure = backpressure;
    u_mem.w_backpressure = backpressure;
    u_mem.b_latency = b_latency;
    u_mem.b_jitter = b_jitter;
    u_mem.error_write = axi_error;
    u_mem.ring_base = ring_base;
    u_mem.ring_size = ring_size;
    u_chk.exact = exact;
    u_chk.latency_limit_us = latency_us;
    u_chk.stop_allowed = (axi_error >= 0 && !has_restart);
    u_chk.dump_channel = dump_channel;
    largest_burst = 1;
    foreach (u_chk.expected_all[n]) begin
      if (u_chk.expected_all[n].count > largest_burst) largest_burst = u_chk.expected_all[n].count;
    end
    if (dump_channel >= 0) begin
      u_chk.dump_fd = $fopen($sformatf("%s/records_ch%0d.txt", case_dir, dump_channel), "w");
      if (u_chk.dump_fd == 0) tb_fail("cannot write the record dump");
    end
    time_base = {16'(seed), 48'h0};
    u_chk.time_base = time_base;
    if (watchdog_clocks == 0) begin
      longint lines;
      longint idle;
      lines = u_lane0.line_count() > u_lane1.line_count() ? u_lane0.line_count()
          : u_lane1.line_count();
      idle = 64'd100 - longint'(gaps);
      watchdog_clocks = 1000000 + 32 * lines * 100 / idle + longint'(tail_clocks);
    end
    $display(
        "tb: exact %0d, backpressure %0d%%, gaps %0d%%, latency limit %.1f us, watchdog %0d clocks, case seed %0d",
        exact, backpressure, gaps, latency_us, watchdog_clocks, case_seed);

    for (int pass = 0; pass < (reset_line >= 0 ? 2 : 1); pass++) begin
      bit reset_pass;
      reset_pass = (pass == 0 && reset_line >= 0);

      // Restart every model for the pass that follows a reset in traffic.
      if (pass > 0) begin
        u_chk.restart();
        u_lane0.stop_request = 0;
        u_lane1.stop_request = 0;
        u_lane0.lines_done = 0;
        u_lane1.lines_done = 0;
        ring_cons = 0;
        ring_software_stop = 0;
        hold_until = 0;
        u_lane0.restart_spacing();
        u_lane1.restart_spacing();
      end

      // Release reset between clock edges.
      repeat (ResetClocks) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      release_clock = cycle;
      $display("tb: reset released at clock %0d", cycle);

      // Run the register setup from the first clock after reset, with early lane samples.
      fork
        play_early();
        u_apb.run_file({case_dir, "/setup.txt"}, ok);
      join
      if (!ok) begin
        tb_fail("setup.txt failed");
        finish_run();
      end
      check_ring_setup();
      u_chk.crc = crc_settings();
      $display("tb: setup done at clock %0d, CRC degree %0d poly 0x%08h reflect %0d", cycle,
               u_chk.crc.degree, u_chk.crc.poly, u_chk.crc.reflect);

      // Play the lanes while software drains the ring.
      u_chk.lanes_start  = cycle;
      u_chk.stop_allowed = reset_pass || (axi_error >= 0 && !has_restart);
      fork
        ring_software();
      join_none
      play_lanes(reset_pass);
      $display("tb: lanes done at clock %0d (%0d and %0d lines)", cycle, u_lane0.lines_done,
               u_lane1.lines_done);

      // Reset the block and the memory in traffic, between clock edges.
      if (reset_pass) begin
        stop_ring_software();
        $display("tb: reset in traffic at clock %0d, lane 0 line %0d, %0d writes outstanding",
                 cycle, u_lane0.lines_done, u_mem.writes_issued - u_mem.writes_done);
        @(negedge clk);
        rst_n = 1'b0;
        continue;
      end

      repeat (tail_clocks) @(posedge clk);
      stop_ring_software();
      drain_ring();
    end

    // Run the final register checks, where the case has them.
    path = {case_dir, "/final.txt"};
    fd   = $fopen(path, "r");
    if (fd != 0) begin
      $fclose(fd);
      u_apb.run_file(path, ok);
      if (!ok) tb_fail("final.txt failed");
    end
    if (axi_error >= 0 && !error_checked) check_error_stop();
    if (incomplete_counters.size() > 0 || min_incomplete > 0) check_incomplete();
    if (min_full_clocks > 0) begin
      $display("tb: ring without room for a %0d-record burst for %0d clocks (%.1f us)",
               largest_burst, full_clocks, clocks_to_us(full_clocks));
      if (full_clocks < min_full_clocks) begin
        tb_fail($sformatf("ring full for %0d clocks, the case needs %0d", full_clocks,
                          min_full_clocks));
      end
    end
    if (u_chk.dump_fd != 0) $fclose(u_chk.dump_fd);
    $display("tb: lanes held %0d and %0d samples by tready, spacing errors %0d and %0d",
             u_lane0.stalls, u_lane1.stalls, u_lane0.spacing_errors, u_lane1.spacing_errors);

    u_chk.final_report(min_found);
    $display("tb: %0d writes issued, %0d completed, %0d interrupt edges, %0d clocks",
             u_mem.writes_issued, u_mem.writes_done, irq_seen, cycle);
    finish_run();
  end

endmodule
