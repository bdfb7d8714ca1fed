// Runner-BDM top-level testbench
module rb_tb;
  import rb_tb_pkg::*;

  `include "rb_regs.vh"

  localparam int HalfPeriodPs = 1389;
  localparam int ResetClocks = 20;
  localparam longint IrqSettle = 64;
  localparam longint IrqTimer = 200;
  localparam longint ReleaseClocks = 2;

  // A cut is timed from a record presented at least CutLead clocks before its write, and takes
  // the bus from the software loop CutHold clocks before the write completes. A write started
  // after an edge completes at the second edge after it.
  localparam longint CutLead = 64;
  localparam longint CutHold = 40;
  localparam longint WriteClocks = 2;

  // A record is published in the clock after its write response handshake and sets RECORDS in
  // the clock after that, and irq is an OR of registers, so irq is first sampled high at the
  // second edge after the handshake. A W1C takes effect in the first clock after its access,
  // so irq is sampled low at the next edge.
  localparam longint RecordsRiseClocks = 2;
  localparam longint ClearFallClocks = 1;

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
  int                      axi_errors[$];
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
  int                      errors_checked;
  bit                      has_restart;
  int                      groups_running;
  longint                  min_full_clocks;
  longint                  full_clocks;
  int                      largest_burst;
  bit                      reset_busy;
  bit                      reset_asserted;

  // restarts placed against a probe channel's next record, and the clock of each matched
  // record's address handshake, by expected record
  typedef struct {
    int     channel;
    int     expected;
    longint enable_edge;
    longint predicted;
    bit     optional;
  } probe_t;
  probe_t                  probes[$];
  longint                  match_aw[int];
  int                      latest_match;

  // interrupt checks
  bit                      irq_logging;
  bit                      irq_log                  [longint];
  longint                  irq_rise_clocks;
  longint                  irq_fall_clocks;
  longint                  apb_write_clocks;
  int                      irq_records_published;

  // check values from the model's independent CRC, by channel, enable, burst and index
  bit              [ 31:0] check_values             [string];
  int                      check_values_compared;
  int                      crc_switches;

  // timed actions: lane 0 line, the operation's words and the options of a restart
  typedef struct {
    longint line;
    string  words[$];
    int     file_line;
    int     restart[4];
  } action_t;
  action_t                 actions[$];

  // Record-timed cuts. Every write's first presentation in this pass and in the calibration
  // pass, by record key (see record_key), counted from the start of the lanes in the
  // calibration.
  bit                      calibrate;
  bit                      calibration_pass;
  longint                  presented_at             [longint];
  longint                  calibrated               [longint];
  longint                  cut_targets              [$];
  bit                      cut_channels             [int];
  longint                  cut_target_of            [int];
  longint                  cut_before               [int];
  longint                  disable_done             [int];
  longint                  enable_done              [int];
  int                      cut_enable               [int];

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
    $display("tb: errors: testbench %0d, lanes %0d and %0d, APB %0d, memory %0d, ring checker %0d",
             tb_errors, u_lane0.errors, u_lane1.errors, u_apb.errors, u_mem.errors, u_chk.errors);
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
            parsed = parse_list(words[1], incomplete_counters);
            foreach (incomplete_counters[k]) parsed &= incomplete_counters[k] <= 9;
          end
          "axi_error": begin
            parsed = parse_list(words[1], axi_errors);
            foreach (axi_errors[k]) parsed &= k == 0 || axi_errors[k] > axi_errors[k-1];
            if (parsed) axi_error = axi_errors[0];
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
              "poll_clocks": begin
                parsed &= value >= 1;
                poll_clocks = int'(value);
              end
              "watchdog_clocks": watchdog_clocks = value;
              "min_incomplete": min_incomplete = int'(value);
              "min_full_clocks": min_full_clocks = value;
              "early_samples": early_samples = int'(value);
              "reset_busy": begin
                parsed &= value <= 1;
                reset_busy = value[0];
              end
              "calibrate": begin
                parsed &= value <= 1;
                calibrate = value[0];
              end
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
    if (ok && calibrate && have.exists("reset_line")) begin
      tb_fail($sformatf("%s asks for a calibration pass and a reset in traffic", path));
      ok = 0;
    end
  endtask

  // Parse numbers of zero or more, separated by commas.
  function automatic bit parse_list(input string word, ref int items[$]);
    string item;
    bit parsed;
    item = "";
    parsed = word.len() > 0;
    for (int i = 0; i <= word.len(); i++) begin
      if (i == word.len() || word.getc(i) == ",") begin
        longint k;
        parsed &= parse_dec(item, k) && k >= 0 && k < 64'h8000_0000;
        if (parsed) items.push_back(int'(k));
        item = "";
      end else begin
        item = {item, string'(word.getc(i))};
      end
    end
    return parsed;
  endfunction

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
        check_value_of(u_mem.records[address]);
        u_chk.last_match = -1;
        u_chk.check_record(u_mem.records[address], ring_cons, u_mem.response_clock[address]);
        if (u_chk.last_match >= 0) begin
          latest_match = u_chk.last_match;
          match_aw[latest_match] = u_mem.aw_clock[address];
        end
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
        if (reset_busy) reset_ports_busy();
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
          "W", "P", "R", "D", "WX", "RX": parsed = 1;
          "I", "K": parsed = words.size() == 2;
          "S": parsed = restart_options(action.words, action.restart);
          "M": begin
            bit [255:0] causes;
            parsed = words.size() == 3 && parse_hex(words[2], causes) > 0 && causes < 256'd128;
          end
          "E", "H", "A":
          parsed = words.size() == 3 && parse_dec(words[2], value) && value >= 0
              && (words[1] != "E" || value < 64);
          "C": begin
            longint field[5];
            parsed = words.size() == 6 || words.size() == 7;
            for (int k = 2; k < words.size() && parsed; k++) begin
              parsed &= parse_dec(words[k], field[k-2]);
            end
            parsed &= field[0] >= 0 && field[0] < 64 && field[1] >= 0 && field[2] >= 0
                && field[2] < 8 && !cut_channels.exists(int'(field[0]));
            parsed &= words.size() == 6 || (field[4] >= WriteClocks && field[4] < 16);
            if (parsed) begin
              cut_channels[int'(field[0])] = 1;
              cut_targets.push_back(record_key(int'(field[0]), int'(field[1]), int'(field[2])));
            end
          end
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

  // Read the options of a restart action: S, S <first> <filler> or S <first> <filler> <probe>
  // <offset>, with first one of RING_PROD, RING_CONS, RING_FAIL and STATUS in hex and the rest
  // in decimal. Options not given are -1.
  function automatic bit restart_options(input string words[$], output int options[4]);
    bit [255:0] address;
    longint value;
    bit parsed;
    options = '{-1, -1, -1, -1};
    if (words.size() == 1) return 1;
    if (words.size() != 3 && words.size() != 5) return 0;
    parsed = parse_hex(words[1], address) > 0 && address < 256'h10000;
    parsed &= address[15:0] == RB_REG_RING_PROD || address[15:0] == RB_REG_RING_CONS
        || address[15:0] == RB_REG_RING_FAIL || address[15:0] == RB_REG_STATUS;
    options[0] = int'(address[15:0]);
    for (int k = 1; k + 1 < words.size() && parsed; k++) begin
      parsed &= parse_dec(words[k+1], value) && value >= 0 && value < (k == 3 ? 1000 : 64);
      options[k] = int'(value);
    end
    return parsed;
  endfunction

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
        "S":
        restart_ring(actions[n].restart[0], actions[n].restart[1], actions[n].restart[2],
                     actions[n].restart[3]);
        "C": begin
          groups_running++;
          fork
            automatic int cut_action = n;
            begin
              cut(actions[cut_action].words);
              groups_running--;
            end
          join_none
        end
        "I": irq_records();
        "K": switch_crc();
        "M": begin
          bit [255:0] causes;
          void'(parse_hex(actions[n].words[1], causes));
          irq_masks(causes < 256'd128 ? 32'(causes) : 32'h0);
        end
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
  // software must: disable, wait for idle, reprogram, enable. With first set, the register it
  // names must not read its cleared value before the restart, and it is read in the clock
  // right after the enable write completes. With filler set, the restart waits until a write
  // of that channel has completed in the ring. With probe set, the enable write is placed to
  // complete offset clocks before the probe channel's next record is expected on AW, at the
  // latency of the last matched record.
  task automatic restart_ring(input int first, input int filler, input int probe,
                              input int offset);
    bit [31:0] value;
    bit [31:0] mask;
    bit error_due;
    longint limit;
    longint start;
    longint predicted;
    time enable_end;
    mask = first == int'(RB_REG_STATUS) ? 32'h4 : 32'hFFFF_FFFF;

    // Wait for the filler's write, then take the APB port from the software loop.
    if (filler >= 0) begin
      limit = cycle + 400000;
      while (!u_mem.channel_done.exists(filler) && cycle < limit) @(posedge clk);
      if (!u_mem.channel_done.exists(filler)) begin
        tb_fail($sformatf("restart: no write of channel %0d completed in the ring", filler));
      end
    end
    while (draining) @(posedge clk);
    draining = 1;

    // Wait for the error stop and check it.
    error_due = filler >= 0 ? u_mem.error_response_at >= 0 : errors_checked < axi_errors.size();
    if (error_due) begin
      $display("tb: restart waits for the error stop");
      u_apb.poll(RB_REG_STATUS, 32'h4, 32'h4);
      u_apb.poll(RB_REG_STATUS, 32'h2, 32'h2);
      drain_ring_locked();
      check_error_stop();
      errors_checked++;
    end

    // Disable and wait for idle.
    u_apb.write(RB_REG_RING_CTRL, 32'h0);
    u_apb.poll(RB_REG_STATUS, 32'h2, 32'h2);
    drain_ring_locked();
    u_apb.check(RB_REG_RING_RSVD, 32'hFFFF, 32'h0);
    $display("tb: ring idle at clock %0d, %0d writes issued, %0d completed", cycle,
             u_mem.writes_issued, u_mem.writes_done);
    if (first >= 0) begin
      u_apb.read(16'(first), value);
      if ((value & mask) == 0) begin
        tb_fail($sformatf("register 0x%04h reads 0x%08h before the restart", first, value));
      end
    end

    // Reprogram.
    u_chk.ring_restart(u_mem.writes_issued);
    u_mem.restart();
    ring_cons = 0;
    u_apb.write(RB_REG_RING_BASE_LO, 32'(ring_base) & 32'hFFFF_FFC0);
    u_apb.write(RB_REG_RING_BASE_HI, {24'h0, ring_base[39:32]});

    // Time the last write from its first clock, so that the enable write can be placed.
    if (probe >= 0) @(posedge clk);
    start = now_edge();
    u_apb.write(RB_REG_RING_SIZE, $unsigned(ring_size));
    if (probe >= 0) place_enable(probe, offset, edge_of(u_apb.last_end) - start, predicted);

    // Enable, with the first read right after the write.
    if (first >= 0) begin
      u_apb.write_then_check(RB_REG_RING_CTRL, 32'h1, 16'(first), mask, 32'h0, enable_end);
    end else begin
      u_apb.write(RB_REG_RING_CTRL, 32'h1);
      enable_end = u_apb.last_end;
    end
    if (probe >= 0) add_probe(probe, edge_of(enable_end), predicted);
    u_apb.check(RB_REG_RING_PROD, 32'hFFFF_FFFF, 32'h0);
    u_apb.check(RB_REG_RING_CONS, 32'hFFFF_FFFF, 32'h0);
    u_apb.check(RB_REG_RING_FAIL, 32'hFFFF_FFFF, 32'h0);
    u_apb.read(RB_REG_STATUS, value);
    if (value[2]) tb_fail($sformatf("STATUS 0x%08h still shows the ring stopped", value));
    $display("tb: ring restarted at clock %0d", cycle);
    draining = 0;
  endtask

  // Wait until the enable write can start so that it completes offset clocks before the probe
  // channel's next record is expected on AW. The record is expected at the latency, from its
  // last lane line to its address handshake, of the last record matched.
  task automatic place_enable(input int probe, input int offset, input longint write_clocks,
                              output longint predicted);
    longint line;
    longint latency;
    longint limit;
    predicted = -1;
    if (latest_match < 0 || u_chk.pending[probe].size() == 0) begin
      tb_fail($sformatf("restart: no record to place the enable against channel %0d", probe));
      return;
    end
    latency = match_aw[latest_match] - line_accept(u_chk.expected_all[latest_match].channel / 32,
                                                   u_chk.expected_all[latest_match].last_line);
    line = u_chk.pending[probe][0].last_line;
    limit = cycle + 400000;
    while (line_accept(probe / 32, line) < 0 && cycle < limit) @(posedge clk);
    predicted = line_accept(probe / 32, line) + latency;
    if (now_edge() >= predicted - longint'(offset) - write_clocks) begin
      tb_fail($sformatf("restart: the enable write cannot complete %0d clocks before clock %0d",
                        offset, predicted));
    end
    while (now_edge() < predicted - longint'(offset) - write_clocks) @(posedge clk);
  endtask

  // Keep a placed restart for the report: the probe's expected record and the clocks.
  function automatic void add_probe(input int probe, input longint enable_edge,
                                    input longint predicted);
    probe_t entry;
    entry.channel = probe;
    entry.expected = -1;
    entry.enable_edge = enable_edge;
    entry.predicted = predicted;
    if (u_chk.pending[probe].size() == 0) return;
    foreach (u_chk.expected_all[n]) begin
      if (u_chk.expected_all[n].file_line == u_chk.pending[probe][0].file_line) entry.expected = n;
    end
    entry.optional = u_chk.pending[probe][0].presence != PresenceRequired;
    $display("tb: ring enabled at edge %0d, channel %0d record expected on AW at edge %0d",
             entry.enable_edge, probe, predicted);
    probes.push_back(entry);
  endfunction

  // Print where each placed restart met its probe record. The placement holds only if every
  // written probe reached AW exactly at its expected clock. The probes must then split at one
  // offset: a record expected fewer clocks after the enable write is dropped, and one expected
  // that many clocks or more after it is written. Where probes may be missing, they must
  // straddle that offset, with one dropped and one written at the next offset.
  function automatic void report_probes();
    longint written_from;
    longint dropped_to;
    bit optional;
    optional = 0;
    written_from = 64'h7FFF_FFFF_FFFF_FFFF;
    dropped_to = -64'h7FFF_FFFF_FFFF_FFFF;
    foreach (probes[k]) begin
      longint placed;
      int n;
      n = probes[k].expected;
      placed = probes[k].predicted - probes[k].enable_edge;
      optional |= probes[k].optional;
      if (n >= 0 && u_chk.found[n] && match_aw.exists(n)) begin
        if (placed < written_from) written_from = placed;
        $display("tb: probe channel %0d due %0d clocks after the enable write: written, AW at %0d",
                 probes[k].channel, placed, match_aw[n] - probes[k].enable_edge);
        if (match_aw[n] != probes[k].predicted) begin
          tb_fail($sformatf("channel %0d record on AW at clock %0d, expected at %0d",
                            probes[k].channel, match_aw[n], probes[k].predicted));
        end
      end else begin
        if (placed > dropped_to) dropped_to = placed;
        $display("tb: probe channel %0d due %0d clocks after the enable write: not written",
                 probes[k].channel, placed);
      end
    end
    if (dropped_to >= written_from) begin
      tb_fail($sformatf("probes dropped up to %0d clocks after the enable write, written from %0d",
                        dropped_to, written_from));
    end else if (optional && dropped_to + 1 != written_from) begin
      tb_fail("no probe was dropped at one offset and written at the next");
    end else if (dropped_to + 1 == written_from) begin
      $display("tb: probe records written from %0d clocks after the enable write", written_from);
    end
  endfunction

  // Key a record by channel, burst sequence number and index. The cut tasks run concurrently
  // and keep no string of their own, because Verilator shares the string variables of an
  // automatic task between its concurrent calls.
  function automatic longint record_key(input int channel, input int burst, input int index);
    return (longint'(channel) << 24) | (longint'(burst) << 3) | longint'(index);
  endfunction

  function automatic string record_name(input longint key);
    return $sformatf("channel %0d burst %0d index %0d", key >> 24, (key >> 3) & 64'hFFFF,
                     key & 64'h7);
  endfunction

  // Take every write that the memory has assembled. After a channel's enable has been set
  // again, a record that carries a message of the old enable is an error, whatever its other
  // fields.
  always @(negedge clk) begin
    while (u_mem.presentations.size() > 0) begin
      presentation_t shown;
      record_fields_t got;
      longint key;
      shown = u_mem.presentations.pop_front();
      got = unpack_record(shown.data);
      key = record_key(got.channel, got.burst_seq, got.index);
      if (!presented_at.exists(key)) presented_at[key] = shown.presented;
      if (calibration_pass || !cut_channels.exists(got.channel)) continue;
      if (disable_done.exists(got.channel)) begin
        $display("tb: %s presented at clock %0d, %0d clocks after its disable%s", record_name(key),
                 shown.presented, shown.presented - disable_done[got.channel],
                 key == cut_target_of[got.channel] ? $sformatf(
                 ", due %0d after it", cut_before[got.channel]) : "");
      end else begin
        $display("tb: %s presented at clock %0d, before its disable", record_name(key),
                 shown.presented);
      end
      if (enable_done.exists(got.channel) && shown.presented > enable_done[got.channel]
          && old_message(got)) begin
        tb_fail($sformatf(
                "%s: record of the old enable (information word 0x%08h) presented at clock %0d, %0d clocks after the enable write completed",
                record_name(key),
                got.info,
                shown.presented,
                shown.presented - enable_done[got.channel]
                ));
      end
    end
  end

  // Tell whether a record carries a message of its channel's enable at the cut.
  function automatic bit old_message(input record_fields_t got);
    foreach (u_chk.expected_all[n]) begin
      if (u_chk.expected_all[n].channel == got.channel
          && u_chk.expected_all[n].enable == cut_enable[got.channel]
          && u_chk.expected_all[n].message == got.message) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Clear a channel's enable so that the write completes a given number of clocks before the
  // clock in which one of its records would be presented, and with a sixth word set it again
  // by a write that completes that many clocks after the first. The record's clock comes from
  // the calibration pass, counted from the latest record of a channel without a cut that leaves
  // CutLead clocks, or from the start of the lanes where none does.
  task automatic cut(input string words[$]);
    longint field[5];
    longint target;
    longint reference;
    longint planned;
    longint limit;
    int channel;
    bit [15:0] control;
    field[4] = -1;
    for (int k = 1; k < words.size(); k++) void'(parse_dec(words[k], field[k-1]));
    if (calibration_pass) return;
    channel = int'(field[0]);
    control = 16'(int'(RB_REG_CH_BASE) + RB_REG_CH_STRIDE * channel);
    target = record_key(channel, int'(field[1]), int'(field[2]));
    cut_target_of[channel] = target;
    cut_before[channel] = field[3];
    if (!calibrated.exists(target)) begin
      tb_fail($sformatf("%s was not presented in the calibration pass", record_name(target)));
      return;
    end

    // Pick the record to time from.
    reference = -1;
    foreach (calibrated[key]) begin
      if (cut_channels.exists(int'(key >> 24))) continue;
      if (calibrated[key] > calibrated[target] - field[3] - CutLead) continue;
      if (reference < 0 || calibrated[key] > calibrated[reference]) reference = key;
    end
    if (reference < 0) begin
      planned = u_chk.lanes_start + calibrated[target] - field[3];
    end else begin
      limit = cycle + 400000;
      while (!presented_at.exists(reference) && cycle < limit) @(posedge clk);
      if (!presented_at.exists(reference)) begin
        tb_fail($sformatf("%s, to time the cut of channel %0d from, was not presented",
                          record_name(reference), channel));
        return;
      end
      planned = presented_at[reference] + calibrated[target] - calibrated[reference] - field[3];
    end

    // Hold the software loop off the bus and start the write two edges before it completes.
    while (now_edge() < planned - CutHold) @(posedge clk);
    while (draining) @(posedge clk);
    draining = 1;
    while (u_apb.busy) @(posedge clk);
    if (now_edge() > planned - WriteClocks) begin
      tb_fail($sformatf("channel %0d: bus free only at clock %0d, too late for a cut at %0d",
                        channel, now_edge(), planned));
      draining = 0;
      return;
    end
    while (now_edge() < planned - WriteClocks) @(posedge clk);
    cut_enable[channel] = u_chk.channel_enable[channel];
    if (field[4] < 0) begin
      u_apb.write(control, 32'h0);
      disable_done[channel] = edge_of(u_apb.last_end);
    end else begin
      time first_end;
      time second_end;
      u_apb.write_pair(control, 32'h0, control, 32'h1, int'(field[4] - WriteClocks), first_end,
                       second_end);
      disable_done[channel] = edge_of(first_end);
      enable_done[channel] = edge_of(second_end);
    end
    draining = 0;
    if (disable_done[channel] != planned) begin
      tb_fail($sformatf("channel %0d: disable completed at clock %0d, planned for %0d", channel,
                        disable_done[channel], planned));
    end
    if (enable_done.exists(channel) && enable_done[channel] - disable_done[channel] != field[4]) begin
      tb_fail($sformatf("channel %0d: enable completed %0d clocks after the disable, planned %0d",
                        channel, enable_done[channel] - disable_done[channel], field[4]));
    end
    $display("tb: channel %0d disabled at clock %0d, %0d clocks before %s is due, timed from %s%s",
             channel, disable_done[channel], field[3], record_name(target),
             reference < 0 ? "the start of the lanes" : record_name(reference),
             enable_done.exists(channel) ? $sformatf(", enabled at clock %0d", enable_done[channel])
             : "");
  endtask

  // End the calibration pass once every cut's record has been presented, and keep each
  // record's clock from the start of the lanes.
  task automatic end_calibration();
    longint limit;
    bit complete;
    limit = cycle + longint'(tail_clocks);
    do begin
      @(posedge clk);
      complete = 1;
      foreach (cut_targets[k]) complete &= presented_at.exists(cut_targets[k]);
    end while (!complete && cycle < limit);
    foreach (presented_at[key]) calibrated[key] = presented_at[key] - u_chk.lanes_start;
    $display("tb: calibration pass done at clock %0d, %0d records presented", cycle,
             calibrated.size());
  endtask

  // Print each cut with the records of its burst that were presented.
  function automatic void report_cuts();
    foreach (cut_before[channel]) begin
      int shown;
      longint first;
      shown = 0;
      first = cut_target_of[channel] & ~64'h7;
      for (int index = 0; index < 8; index++) begin
        if (presented_at.exists(first | longint'(index))) shown++;
      end
      $display("tb: cut channel %0d, %0d clocks before %s%s: %0d records of the burst presented",
               channel, cut_before[channel], record_name(cut_target_of[channel]),
               enable_done.exists(channel) ? $sformatf(
               ", enable %0d clocks after", enable_done[channel] - disable_done[channel]) : "",
               shown);
    end
  endfunction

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
    bit [31:0] error_count;
    if (u_mem.error_response_at < 0) begin
      tb_fail($sformatf("write %0d, chosen for an error response, was never answered",
                        axi_errors[errors_checked]));
      return;
    end
    u_apb.read(RB_REG_STATUS, status);
    u_apb.read(RB_REG_RING_PROD, prod);
    u_apb.read(RB_REG_RING_FAIL, fail_word);
    u_apb.read(RB_REG_AXI_ERR, error_count);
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
    if (error_count != $unsigned(errors_checked + 1)) begin
      tb_fail($sformatf("AXI_ERR %0d, %0d error responses so far", error_count,
                        errors_checked + 1));
    end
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

  // Edge index of a simulation time: edge k is the k-th rising clock edge from 0.
  function automatic longint edge_of(input time at);
    return longint'((at - time'(HalfPeriodPs)) / time'(2 * HalfPeriodPs));
  endfunction

  function automatic longint now_edge();
    return edge_of($time);
  endfunction

  // irq as sampled at every edge while the interrupt checks log it
  always @(posedge clk) if (irq_logging) irq_log[cycle] = irq;

  // First logged edge from first to last where irq has a value, or -1.
  function automatic longint irq_first(input longint first, input longint last, input bit value);
    for (longint x = first; x <= last; x++) begin
      if (irq_log.exists(x) && irq_log[x] == value) return x;
    end
    return -1;
  endfunction

  // Compare the logged irq with one value over a span of edges.
  function automatic void irq_expect(input longint first, input longint last, input bit value,
                                     input string what);
    for (longint x = first; x <= last; x++) begin
      if (!irq_log.exists(x) || irq_log[x] != value) begin
        tb_fail($sformatf("irq %s at edge %0d (%0d clocks into %0d to %0d), expected %0d: %s",
                          irq_log.exists(x) ? (irq_log[x] ? "high" : "low") : "not logged", x,
                          x - first, first, last, value, what));
        return;
      end
    end
  endfunction

  // Wait until a write response is held in the memory.
  task automatic wait_response(output bit ok);
    longint limit;
    limit = cycle + 400000;
    while (!u_mem.response_waiting() && cycle < limit) @(posedge clk);
    ok = u_mem.response_waiting();
    if (!ok) tb_fail($sformatf("interrupt checks: no record to publish by clock %0d", cycle));
  endtask

  // Wait until two write responses are held, so that two records can be published close
  // together whatever the spacing of the case's records.
  task automatic wait_two_responses(output bit ok);
    longint limit;
    limit = cycle + 400000;
    while (!u_mem.two_responses_waiting() && cycle < limit) @(posedge clk);
    ok = u_mem.two_responses_waiting();
    if (!ok) tb_fail($sformatf("interrupt checks: no two records to publish by clock %0d", cycle));
  endtask

  // Release the held response so that its handshake falls on a chosen edge.
  task automatic release_at_edge(input longint handshake, output longint taken);
    int done;
    done = u_mem.writes_done;
    u_mem.release_at = handshake - 1;
    while (u_mem.writes_done == done) @(posedge clk);
    taken = u_mem.last_response_edge;
    if (taken != handshake) begin
      tb_fail($sformatf("response released at edge %0d, asked for %0d", taken, handshake));
    end
  endtask

  // Publish one record a few clocks from now; returns the edge of its write response.
  task automatic publish_one(output longint taken, output bit ok);
    wait_response(ok);
    if (!ok) return;
    release_at_edge(now_edge() + 4, taken);
    irq_records_published++;
  endtask

  // Write IRQ_STATUS so that the write completes on a chosen edge; returns the edge.
  task automatic w1c_at_edge(input bit [31:0] bits, input longint complete_edge,
                             output longint done_edge);
    while (now_edge() < complete_edge - apb_write_clocks) @(posedge clk);
    u_apb.write(RB_REG_IRQ_STATUS, bits);
    done_edge = edge_of(u_apb.last_end);
  endtask

  // Clear RECORDS with nothing published nearby and measure the clocks from the write to irq low.
  task automatic clear_records(output longint fall_clocks);
    longint start;
    longint done_edge;
    longint low;
    start = now_edge() + 1;
    while (now_edge() < start) @(posedge clk);
    u_apb.write(RB_REG_IRQ_STATUS, 32'h1);
    done_edge = edge_of(u_apb.last_end);
    apb_write_clocks = done_edge - start;
    repeat (int'(IrqSettle)) @(posedge clk);
    low = irq_first(done_edge, done_edge + IrqSettle - 2, 1'b0);
    fall_clocks = low - done_edge;
    if (low < 0) begin
      tb_fail($sformatf("irq still high %0d clocks after RECORDS was cleared", IrqSettle));
    end
    else irq_expect(low, now_edge() - 1, 1'b0, "after RECORDS was cleared");
    u_apb.check(RB_REG_IRQ_STATUS, 32'h1, 32'h0);
  endtask

  // Clear RECORDS again; irq must fall as fast as the first time.
  task automatic clear_again();
    longint fall;
    clear_records(fall);
    if (fall != irq_fall_clocks) begin
      tb_fail($sformatf("irq fell %0d clocks after a W1C, %0d the first time", fall,
                        irq_fall_clocks));
    end
  endtask

  // Publish one record and return the clocks from its response to irq high.
  task automatic publish_and_rise(input longint quiet_from, output longint rise_clocks,
                                  output bit ok);
    longint taken;
    longint high;
    rise_clocks = -1;
    publish_one(taken, ok);
    if (!ok) return;
    repeat (int'(IrqSettle)) @(posedge clk);
    high = irq_first(taken, taken + IrqSettle - 2, 1'b1);
    if (high < 0) begin
      tb_fail($sformatf("irq not high within %0d clocks of a record with count 1", IrqSettle));
      ok = 0;
      return;
    end
    irq_expect(quiet_from, high - 1, 1'b0, "before the record was published");
    irq_expect(high, now_edge() - 1, 1'b1, "after the record was published");
    rise_clocks = high - taken;
  endtask

  // Check RECORDS coalescing by count and by timer, and a W1C of IRQ_STATUS that meets a new
  // record in one clock, against the irq pin at every edge. The memory holds each write
  // response until the checks release it, so every publication falls on a chosen edge.
  task automatic irq_records();
    longint rise;
    longint taken;
    longint quiet;
    longint expected_edge;
    longint high;
    bit ok;
    int same_clock;

    while (draining) @(posedge clk);
    draining = 1;
    u_mem.hold_responses = 1;
    irq_logging = 1;
    $display("tb: interrupt checks start at clock %0d", cycle);
    u_apb.write(RB_REG_IRQ_ENABLE, 32'h0);
    u_apb.write(RB_REG_IRQ_COAL, 32'h0000_0001);
    u_apb.write(RB_REG_IRQ_STATUS, 32'h7F);
    u_apb.write(RB_REG_IRQ_ENABLE, 32'h1);
    u_apb.check(RB_REG_IRQ_STATUS, 32'h1, 32'h0);

    // Measure the response-to-irq and clear-to-irq clocks on a lone record. Later steps
    // compare with these measured figures, so that one wrong figure fails once.
    quiet = now_edge();
    publish_and_rise(quiet, irq_rise_clocks, ok);
    if (!ok) begin
      irq_records_end();
      return;
    end
    clear_records(irq_fall_clocks);
    $display("tb: irq rises %0d clocks after a write response, falls %0d clocks after a W1C",
             irq_rise_clocks, irq_fall_clocks);
    if (irq_rise_clocks != RecordsRiseClocks) begin
      tb_fail($sformatf("irq rose %0d clocks after a write response handshake, expected %0d",
                        irq_rise_clocks, RecordsRiseClocks));
    end
    if (irq_fall_clocks != ClearFallClocks) begin
      tb_fail($sformatf("irq fell %0d clocks after a W1C of RECORDS, expected %0d",
                        irq_fall_clocks, ClearFallClocks));
    end

    // Count 3 without timer: two records leave irq low, the third raises it.
    u_apb.write(RB_REG_IRQ_COAL, 32'h0000_0003);
    quiet = now_edge();
    for (int n = 0; n < 2; n++) begin
      publish_one(taken, ok);
      if (!ok) break;
    end
    publish_one(taken, ok);
    repeat (int'(IrqSettle)) @(posedge clk);
    irq_expect(quiet, taken + irq_rise_clocks - 1, 1'b0, "before the third record, count 3");
    irq_expect(taken + irq_rise_clocks, now_edge() - 1, 1'b1, "from the third record, count 3");

    // A record published while RECORDS is set does not count after the clear.
    publish_one(taken, ok);
    clear_again();
    quiet = now_edge();
    for (int n = 0; n < 2; n++) publish_one(taken, ok);
    repeat (int'(IrqSettle)) @(posedge clk);
    irq_expect(quiet, now_edge() - 1, 1'b0, "two records after the clear, count 3");
    publish_one(taken, ok);
    repeat (int'(IrqSettle)) @(posedge clk);
    irq_expect(quiet, taken + irq_rise_clocks - 1, 1'b0, "before the third record after the clear");
    irq_expect(taken + irq_rise_clocks, now_edge() - 1, 1'b1,
               "from the third record after the clear");
    clear_again();

    // Count 0 acts as 1.
    u_apb.write(RB_REG_IRQ_COAL, 32'h0000_0000);
    quiet = now_edge();
    publish_one(taken, ok);
    repeat (int'(IrqSettle)) @(posedge clk);
    irq_expect(quiet, taken + irq_rise_clocks - 1, 1'b0, "before the record, count 0");
    irq_expect(taken + irq_rise_clocks, now_edge() - 1, 1'b1, "from the record, count 0");
    clear_again();

    // Timer without count: the timer runs from the first record after the clear, and a second
    // record does not restart it. It has run its clocks in the timer-th clock after the
    // publication, and RECORDS is set in the clock after that, as for the count.
    u_apb.write(RB_REG_IRQ_COAL, {24'(IrqTimer), 8'hFF});
    wait_two_responses(ok);
    quiet = now_edge();
    publish_one(taken, ok);
    repeat (int'(IrqTimer / 4)) @(posedge clk);
    begin
      longint second;
      publish_one(second, ok);
      $display("tb: second record %0d clocks after the first, while the timer runs",
               second - taken);
      if (second - taken >= IrqTimer) tb_fail("the second record came after the timer ran out");
    end
    expected_edge = taken + RecordsRiseClocks + IrqTimer;
    while (now_edge() < expected_edge + IrqSettle) @(posedge clk);
    high = irq_first(quiet, expected_edge + IrqSettle - 2, 1'b1);
    $display("tb: timer %0d raised irq %0d clocks after the first record's response, expected %0d",
             IrqTimer, high - taken, expected_edge - taken);
    if (high != expected_edge) begin
      tb_fail($sformatf("timer %0d: irq high at edge %0d, expected %0d (first record at %0d)",
                        IrqTimer, high, expected_edge, taken));
    end else begin
      irq_expect(quiet, high - 1, 1'b0, "before the timer ran out");
      irq_expect(high, now_edge() - 1, 1'b1, "after the timer ran out");
    end
    clear_again();

    // No record after the clear: the timer does not run.
    quiet = now_edge();
    repeat (int'(2 * IrqTimer)) @(posedge clk);
    irq_expect(quiet, now_edge() - 1, 1'b0, "no record since the clear, timer only");

    // Count 2 with a longer timer: the count comes first.
    u_apb.write(RB_REG_IRQ_COAL, {24'(3 * IrqTimer), 8'h02});
    wait_two_responses(ok);
    quiet = now_edge();
    publish_one(taken, ok);
    publish_one(taken, ok);
    repeat (int'(IrqSettle)) @(posedge clk);
    irq_expect(quiet, taken + irq_rise_clocks - 1, 1'b0, "before the second record, count 2");
    irq_expect(taken + irq_rise_clocks, now_edge() - 1, 1'b1, "from the second record, count 2");
    clear_again();

    // W1C of RECORDS placed from two clocks before to two clocks after the clock in which a new
    // record sets it. In the same clock the cause stays set, so irq never falls.
    u_apb.write(RB_REG_IRQ_COAL, 32'h0000_0001);
    same_clock = 0;
    for (int offset = -2; offset <= 2; offset++) begin
      longint write_edge;
      longint done_edge;
      longint set_edge;
      longint clear_edge;
      longint response_edge;
      int responses_before;
      bit [31:0] status;
      quiet = now_edge();
      publish_and_rise(quiet, rise, ok);
      if (!ok) break;
      if (rise != irq_rise_clocks) begin
        tb_fail($sformatf("irq rose %0d clocks after a response, %0d before", rise,
                          irq_rise_clocks));
      end
      wait_response(ok);
      if (!ok) break;
      responses_before = u_mem.writes_done;
      write_edge = now_edge() + 8 + irq_rise_clocks + apb_write_clocks;
      response_edge = write_edge + irq_fall_clocks + longint'(offset) - irq_rise_clocks;
      u_mem.release_at = response_edge - 1;
      w1c_at_edge(32'h1, write_edge, done_edge);
      while (u_mem.writes_done == responses_before) @(posedge clk);
      response_edge = u_mem.last_response_edge;
      irq_records_published++;
      repeat (int'(IrqSettle)) @(posedge clk);
      set_edge = response_edge + irq_rise_clocks;
      clear_edge = done_edge + irq_fall_clocks;
      if (set_edge == clear_edge) same_clock++;
      $display("tb: W1C at edge %0d, record response at edge %0d, clear %0d clocks from the set",
               done_edge, response_edge, clear_edge - set_edge);
      for (longint x = done_edge - 4; x < now_edge(); x++) begin
        bit want;
        want = x < clear_edge || (set_edge >= clear_edge && x >= set_edge);
        if (!irq_log.exists(x) || irq_log[x] != want) begin
          tb_fail($sformatf("irq at edge %0d is %0d, expected %0d (W1C done at %0d, record at %0d)",
                            x, irq_log.exists(x) ? int'(irq_log[x]) : -1, want, done_edge,
                            response_edge));
          break;
        end
      end
      u_apb.read(RB_REG_IRQ_STATUS, status);
      if (status[0] != (set_edge >= clear_edge)) begin
        tb_fail($sformatf("IRQ_STATUS 0x%08h after a W1C %0d clocks from a new record", status,
                          clear_edge - set_edge));
      end
      if (status[0]) clear_again();
    end
    if (same_clock == 0) tb_fail("no W1C met a new record in the same clock");
    irq_records_end();
  endtask

  // Let the held responses go and hand the ring back to software.
  task automatic irq_records_end();
    u_mem.hold_responses = 0;
    u_apb.write(RB_REG_IRQ_COAL, 32'h0000_0001);
    $display("tb: interrupt record checks done at clock %0d, %0d records published one by one",
             cycle, irq_records_published);
    irq_logging = 0;
    irq_log.delete();
    draining = 0;
  endtask

  // With every event of the case over, IRQ_STATUS must hold exactly the causes the model
  // expects. irq must then follow the OR of the enabled causes for every enable mask, and each
  // cause must clear alone.
  task automatic irq_masks(input bit [31:0] expected);
    bit [31:0] status;
    bit [31:0] remaining;
    while (draining) @(posedge clk);
    draining = 1;
    irq_logging = 1;
    $display("tb: interrupt mask checks at clock %0d, expected causes 0x%02h", cycle, expected);
    u_apb.write(RB_REG_IRQ_STATUS, 32'h1);
    u_apb.read(RB_REG_IRQ_STATUS, status);
    if (status != expected) begin
      tb_fail($sformatf("IRQ_STATUS 0x%08h, the model expects 0x%08h", status, expected));
    end
    for (bit [31:0] mask = 0; mask < 128; mask++) begin
      longint first;
      u_apb.write(RB_REG_IRQ_ENABLE, mask);
      first = now_edge() + 4;
      repeat (8) @(posedge clk);
      irq_expect(first, now_edge() - 1, |(status & mask),
                 $sformatf("IRQ_ENABLE 0x%02h, IRQ_STATUS 0x%02h", mask, status));
    end
    u_apb.check(RB_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h7F);
    remaining = status;
    for (int cause = 0; cause < 7; cause++) begin
      longint first;
      if (!status[cause]) continue;
      u_apb.write(RB_REG_IRQ_STATUS, 32'h1 << cause);
      remaining[cause] = 1'b0;
      u_apb.check(RB_REG_IRQ_STATUS, 32'hFFFF_FFFF, remaining);
      first = now_edge() + 2;
      repeat (8) @(posedge clk);
      irq_expect(first, now_edge() - 1, |remaining, $sformatf("cause %0d cleared alone", cause));
    end
    u_apb.write(RB_REG_IRQ_ENABLE, 32'h0);
    irq_logging = 0;
    irq_log.delete();
    draining = 0;
  endtask

  // Read the check values that the model computed with an independent CRC for every record.
  task automatic load_check_values(input string path, output bit ok);
    int fd;
    int number;
    string line;
    string words[$];
    ok = 1;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      longint value[4];
      bit [255:0] check;
      bit parsed;
      number++;
      if (is_blank_or_comment(line)) continue;
      split_words(line, words);
      parsed = words.size() == 5;
      for (int k = 0; k < 4 && parsed; k++) begin
        parsed &= parse_dec(words[k], value[k]) && value[k] >= 0;
      end
      parsed &= words.size() == 5 && parse_hex(words[4], check) > 0 && check[255:32] == 0;
      if (!parsed) begin
        tb_fail($sformatf("%s line %0d cannot be parsed: %s", path, number, line));
        ok = 0;
        break;
      end
      check_values[$sformatf("%0d %0d %0d %0d", value[0], value[1], value[2], value[3])] =
          check[31:0];
    end
    $fclose(fd);
    $display("tb: %0d check values from %s", check_values.size(), path);
  endtask

  // Compare a record's check value and pass bit with the model's independent check value.
  function automatic void check_value_of(input record_t record);
    record_fields_t got;
    string key;
    bit [31:0] field;
    got = unpack_record(record);
    key = $sformatf("%0d %0d %0d %0d", got.channel, u_chk.channel_enable[got.channel],
                    got.burst_seq, got.index);
    if (!check_values.exists(key)) return;
    check_values_compared++;
    field = crc_field(got.message, u_chk.crc.degree);
    if (got.check_value != check_values[key] || got.crc_pass != int'(field == check_values[key]))
    begin
      tb_fail($sformatf(
              "channel %0d burst %0d index %0d: V 0x%08h pass %0d, independent CRC gives V 0x%08h",
              got.channel,
              got.burst_seq,
              got.index,
              got.check_value,
              got.crc_pass,
              check_values[key]
              ));
    end
  endfunction

  // Drain the ring with the CRC settings in force, then take the settings written since.
  task automatic switch_crc();
    drain_ring();
    u_chk.crc = crc_settings();
    crc_switches++;
    $display("tb: CRC from clock %0d: degree %0d poly 0x%08h init 0x%08h xorout 0x%08h reflect %0d",
             cycle, u_chk.crc.degree, u_chk.crc.poly, u_chk.crc.init, u_chk.crc.xorout,
             u_chk.crc.reflect);
  endtask

  // Reset the block and the memory while both lanes present samples, writes are outstanding
  // and an APB transfer is in its access phase.
  task automatic reset_ports_busy();
    longint limit;
    bit found;
    stop_ring_software();
    fork
      begin
        bit [31:0] unused;
        while (!reset_asserted) u_apb.read(RB_REG_ID, unused);
      end
    join_none
    limit = cycle + 400000;
    found = 0;
    while (!found && cycle < limit) begin
      @(negedge clk);
      found = s0_axis_tvalid && s1_axis_tvalid && psel && penable
          && u_mem.writes_issued > u_mem.writes_done;
    end
    if (!found) tb_fail("no clock found with every port busy for the reset");
    reset_asserted = 1;
    rst_n = 1'b0;
    $display("tb: reset at clock %0d, lane 0 line %0d, lanes and APB busy, %0d writes outstanding",
             cycle, u_lane0.lines_done, u_mem.writes_issued - u_mem.writes_done);
  endtask

  // After a reset with every port busy, each port must take its first access promptly: the
  // first lane sample once the internal reset ends, and the first write at a ready memory.
  task automatic check_first_accesses();
    longint lane_clocks;
    lane_clocks = u_lane0.early_first_accept - release_clock;
    $display("tb: after the release, first lane sample in %0d clocks, first write at %0d and %0d",
             lane_clocks, u_mem.first_aw_edge - release_clock, u_mem.first_w_edge - release_clock);
    if (lane_clocks > ReleaseClocks + 1) begin
      tb_fail($sformatf("first lane sample accepted %0d clocks after the release", lane_clocks));
    end
    if (u_mem.first_aw_edge < 0 || u_mem.first_w_edge < 0) begin
      tb_fail("no write after the reset");
    end
  endtask

  // Stop a hung run at once. Other errors let the run go on to its end, unless +max_errors
  // sets a limit.
  always @(posedge clk) begin
    if (watchdog_clocks > 0 && cycle >= watchdog_clocks) begin
      $display("ERROR: tb: watchdog expired at clock %0d", cycle);
      tb_errors++;
      finish_run();
    end
    if (max_errors > 0 && total_errors() > max_errors) begin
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
    max_errors = 0;
    records = -1;
    reset_line = -1;
    ring_software_running = 0;
    case_seed = -1;
    min_incomplete = 0;
    early_samples = 0;
    dump_channel = -1;
    draining = 0;
    hold_until = 0;
    errors_checked = 0;
    latest_match = -1;
    has_restart = 0;
    groups_running = 0;
    min_full_clocks = 0;
    full_clocks = 0;
    reset_busy = 0;
    reset_asserted = 0;
    calibrate = 0;
    calibration_pass = 0;
    irq_logging = 0;
    irq_rise_clocks = 0;
    irq_fall_clocks = 0;
    apb_write_clocks = 2;
    irq_records_published = 0;
    check_values_compared = 0;
    crc_switches = 0;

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
    if ($value$plusargs("axi_error=%d", axi_error)) axi_errors = '{axi_error};
    u_lane0.load({case_dir, "/lane0.txt"}, ok);
    all_ok &= ok;
    u_lane1.load({case_dir, "/lane1.txt"}, ok);
    all_ok &= ok;
    u_chk.load({case_dir, "/expected.txt"}, ok);
    all_ok &= ok;
    load_actions({case_dir, "/actions.txt"}, ok);
    all_ok &= ok;
    load_check_values({case_dir, "/check_values.txt"}, ok);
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
    u_mem.error_writes = axi_errors;
    u_mem.ring_base = ring_base;
    u_mem.ring_size = ring_size;
    u_mem.ready_after_reset = reset_busy;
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

    for (int pass = 0; pass < (reset_line >= 0 || calibrate ? 2 : 1); pass++) begin
      bit reset_pass;
      reset_pass = (pass == 0 && reset_line >= 0);
      calibration_pass = (pass == 0 && calibrate);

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
        presented_at.delete();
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

      // Reset the block and the memory after the calibration pass, between clock edges.
      if (calibration_pass) begin
        end_calibration();
        stop_ring_software();
        @(negedge clk);
        rst_n = 1'b0;
        continue;
      end

      // Reset the block and the memory in traffic, between clock edges.
      if (reset_pass && reset_busy) continue;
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

    if (reset_busy) check_first_accesses();

    // The final checks of a case with cuts read RING_RSVD, which must be 0 once nothing is in
    // flight.
    if (cut_channels.size() > 0) begin
      report_cuts();
      if (!u_mem.idle() || m_axi_awvalid || m_axi_wvalid) tb_fail("writes pending at the final checks");
    end

    // Run the final register checks, where the case has them.
    path = {case_dir, "/final.txt"};
    fd   = $fopen(path, "r");
    if (fd != 0) begin
      $fclose(fd);
      u_apb.run_file(path, ok);
      if (!ok) tb_fail("final.txt failed");
    end
    if (errors_checked < axi_errors.size()) check_error_stop();
    if (probes.size() > 0) report_probes();
    if (incomplete_counters.size() > 0 || min_incomplete > 0) check_incomplete();
    if (min_full_clocks > 0) begin
      $display("tb: ring without room for a %0d-record burst for %0d clocks (%.1f us)",
               largest_burst, full_clocks, clocks_to_us(full_clocks));
      if (full_clocks < min_full_clocks) begin
        tb_fail($sformatf("ring full for %0d clocks, the case needs %0d", full_clocks,
                          min_full_clocks));
      end
    end
    if (check_values.size() > 0) begin
      $display("tb: %0d records compared with the independent check value, CRC taken %0d times",
               check_values_compared, crc_switches);
      if (check_values_compared < check_values.size()) begin
        tb_fail("not every expected record was compared with its check value");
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
