// Runner-BDM lane testbench
module rb_lane_tb;
  import rb_tb_pkg::*;

  localparam int Lane = 0;
  localparam int Channels = 32;
  localparam int HalfPeriodPs = 1389;
  localparam int ResetClocks = 20;
  localparam int DrainClocks = 256;

  // register reset values
  localparam bit [63:0] UwReset = 64'h4314F472_5BB357E0;
  localparam bit [31:0] DetThrReset = 32'h0000_3800;
  localparam bit [31:0] DetFloorReset = 32'h0000_0020;
  localparam bit [31:0] HdrThrReset = 32'h0000_0060;
  localparam bit [31:0] TimLoopReset = 32'h000D_1007;
  localparam bit [31:0] CarLoopReset = 32'h0800_0801;
  localparam bit [31:0] AgcReset = 32'h000C_0200;
  localparam bit [31:0] LockThrReset = 32'h0000_2000;
  localparam bit [31:0] Punct23Reset = 32'h0002_0007;
  localparam bit [31:0] Punct34Reset = 32'h0003_001B;
  localparam bit [31:0] StepReset = 32'hB60B_60B6;

  // register addresses
  localparam int RegUwLo = 'h010;
  localparam int RegUwHi = 'h014;
  localparam int RegDetThr = 'h018;
  localparam int RegDetFloor = 'h038;
  localparam int RegHdrThr = 'h01C;
  localparam int RegTimLoop = 'h020;
  localparam int RegCarLoop = 'h024;
  localparam int RegAgc = 'h028;
  localparam int RegLockThr = 'h02C;
  localparam int RegPunct23 = 'h030;
  localparam int RegPunct34 = 'h034;
  localparam int RegChBase = 'h1000;

  // clock, reset and station time
  logic            clk;
  logic            rst_n;
  longint          cycle;
  logic   [  63:0] station_time;

  // sample lane
  logic            s_axis_tvalid;
  logic            s_axis_tready;
  logic   [  31:0] s_axis_tdata;
  logic   [   7:0] s_axis_tuser;

  // configuration as the register block presents it
  logic   [  31:0] ch_enable;
  logic   [  31:0] ch_start;
  logic   [  31:0] enable_q;
  logic   [  63:0] ch_epoch;
  logic   [1023:0] ch_step;
  logic   [  63:0] uw;
  logic   [  31:0] det_thr;
  logic   [  31:0] det_floor;
  logic   [  31:0] hdr_thr;
  logic   [  31:0] tim_loop;
  logic   [  31:0] car_loop;
  logic   [  31:0] agc;
  logic   [  31:0] lock_thr;
  logic   [  31:0] punct23;
  logic   [  31:0] punct34;

  // decoder side
  logic            bd_valid;
  logic   [   4:0] bd_ch;
  logic   [   3:0] bd_tag;
  logic   [  10:0] bd_start;
  logic   [   2:0] bd_count;
  logic            tk_valid;
  logic   [   4:0] tk_ch;
  logic   [   3:0] tk_tag;
  logic            tk_final;
  logic            ab_valid;
  logic   [   4:0] ab_ch;
  logic   [   3:0] ab_tag;
  logic   [  10:0] ab_resume;
  logic            rd_req;
  logic   [   4:0] rd_ch;
  logic   [   7:0] rd_addr;
  logic            rd_gnt;
  logic            rd_valid;
  logic   [  31:0] rd_data;
  logic            free_valid;
  logic   [   4:0] free_ch;
  logic   [  10:0] free_ptr;

  // lane outputs that only the monitors read
  logic            bi_valid;
  logic   [   4:0] bi_ch;
  logic   [   3:0] bi_tag;
  logic   [  63:0] bi_time;
  logic   [  15:0] bi_freq;
  logic   [  15:0] bi_snr;
  logic            bi_lock;
  logic            bi_spare;
  logic   [   1:0] bi_rate;
  logic   [   2:0] bi_count;
  logic   [  15:0] bi_bseq;
  logic   [   1:0] st_valid;
  logic   [  11:0] st_ch;
  logic   [   7:0] st_id;
  logic   [  31:0] st_inc;
  logic            lane_err;
  logic            hdr_err;
  logic            overflow;
  logic   [  31:0] busy;

  // case
  string           case_dir;
  string           out_dir;
  int              seed;
  longint          reset_line;
  longint          tail_clocks;
  longint          watchdog_clocks;
  int              cfg_fd = 0;
  int              tb_errors;
  string           setup_ops       [$];
  longint          action_line     [$];
  string           action_op       [$];

  rb_lane #(
      .LANE(Lane)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .station_time_i (station_time),
      .rg_ch_enable_i (ch_enable),
      .rg_ch_start_i  (ch_start),
      .rg_ch_epoch_i  (ch_epoch),
      .rg_ch_step_i   (ch_step),
      .rg_uw_i        (uw),
      .rg_det_thr_i   (det_thr[15:0]),
      .rg_det_floor_i (det_floor[15:0]),
      .rg_hdr_thr_i   (hdr_thr[7:0]),
      .rg_tim_loop_i  (tim_loop),
      .rg_car_loop_i  (car_loop),
      .rg_agc_i       (agc),
      .rg_lock_thr_i  (lock_thr[15:0]),
      .rg_punct23_i   (punct23[19:0]),
      .rg_punct34_i   (punct34[19:0]),
      .ln_bd_valid_o  (bd_valid),
      .ln_bd_ch_o     (bd_ch),
      .ln_bd_tag_o    (bd_tag),
      .ln_bd_start_o  (bd_start),
      .ln_bd_count_o  (bd_count),
      .ln_tk_valid_o  (tk_valid),
      .ln_tk_ch_o     (tk_ch),
      .ln_tk_tag_o    (tk_tag),
      .ln_tk_final_o  (tk_final),
      .ln_ab_valid_o  (ab_valid),
      .ln_ab_ch_o     (ab_ch),
      .ln_ab_tag_o    (ab_tag),
      .ln_ab_resume_o (ab_resume),
      .dc_rd_req_i    (rd_req),
      .dc_rd_ch_i     (rd_ch),
      .dc_rd_addr_i   (rd_addr),
      .ln_rd_gnt_o    (rd_gnt),
      .ln_rd_valid_o  (rd_valid),
      .ln_rd_data_o   (rd_data),
      .dc_free_valid_i(free_valid),
      .dc_free_ch_i   (free_ch),
      .dc_free_ptr_i  (free_ptr),
      .ln_bi_valid_o  (bi_valid),
      .ln_bi_ch_o     (bi_ch),
      .ln_bi_tag_o    (bi_tag),
      .ln_bi_time_o   (bi_time),
      .ln_bi_freq_o   (bi_freq),
      .ln_bi_snr_o    (bi_snr),
      .ln_bi_lock_o   (bi_lock),
      .ln_bi_spare_o  (bi_spare),
      .ln_bi_rate_o   (bi_rate),
      .ln_bi_count_o  (bi_count),
      .ln_bi_bseq_o   (bi_bseq),
      .ln_st_valid_o  (st_valid),
      .ln_st_ch_o     (st_ch),
      .ln_st_id_o     (st_id),
      .ln_st_inc_o    (st_inc),
      .ln_lane_err_o  (lane_err),
      .ln_hdr_err_o   (hdr_err),
      .ln_overflow_o  (overflow),
      .ln_busy_o      (busy)
  );

  rb_axis_src #(
      .LANE(Lane)
  ) u_src (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tuser (s_axis_tuser)
  );

  rb_lane_dec #(
      .CHANNELS(Channels)
  ) u_dec (
      .clk       (clk),
      .rst_n     (rst_n),
      .ch_enable (ch_enable),
      .ch_start  (ch_start),
      .bd_valid  (bd_valid),
      .bd_ch     (bd_ch),
      .bd_tag    (bd_tag),
      .bd_start  (bd_start),
      .bd_count  (bd_count),
      .tk_valid  (tk_valid),
      .tk_ch     (tk_ch),
      .tk_tag    (tk_tag),
      .tk_final  (tk_final),
      .ab_valid  (ab_valid),
      .ab_ch     (ab_ch),
      .ab_tag    (ab_tag),
      .ab_resume (ab_resume),
      .rd_req    (rd_req),
      .rd_ch     (rd_ch),
      .rd_addr   (rd_addr),
      .rd_gnt    (rd_gnt),
      .free_valid(free_valid),
      .free_ch   (free_ch),
      .free_ptr  (free_ptr)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  assign station_time = 64'h0000_0100_0000_0000 + $unsigned(cycle);

  function automatic void fail(input string text);
    tb_errors++;
    $display("ERROR: lane tb: %s", text);
  endfunction

  function automatic int total_errors();
    return tb_errors + u_src.errors + u_dec.errors;
  endfunction

  // Write every change of the configuration as the lane samples it, for the comparator.
  logic seen_reset;
  logic [31:0] seen_enable;
  logic [63:0] seen_epoch;
  logic [1023:0] seen_step;
  logic [319:0] seen_regs;
  logic [319:0] regs;

  assign regs = {uw, det_thr, hdr_thr, tim_loop, car_loop, agc, lock_thr, punct23, punct34};

  always @(posedge clk) begin
    if (cfg_fd != 0) begin
      if (seen_reset !== !rst_n) $fwrite(cfg_fd, "%0d reset %0d\n", cycle, !rst_n);
      if (rst_n && seen_regs !== regs) begin
        $fwrite(cfg_fd, "%0d regs %016h %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, uw, det_thr,
                hdr_thr, tim_loop, car_loop, agc, lock_thr, punct23, punct34);
      end
      for (int c = 0; c < Channels; c++) begin
        if (rst_n && seen_step[c*32+:32] !== ch_step[c*32+:32]) begin
          $fwrite(cfg_fd, "%0d step %0d %0d\n", cycle, c, ch_step[c*32+:32]);
        end
        if (rst_n && (seen_enable[c] !== ch_enable[c] || seen_epoch[c*2+:2] !== ch_epoch[c*2+:2])) begin
          $fwrite(cfg_fd, "%0d enable %0d %0d %0d %0d\n", cycle, c, ch_enable[c], ch_start[c],
                  ch_epoch[c*2+:2]);
        end
      end
      seen_reset  <= !rst_n;
      seen_regs   <= rst_n ? regs : 'x;
      seen_step   <= rst_n ? ch_step : 'x;
      seen_enable <= rst_n ? ch_enable : 'x;
      seen_epoch  <= rst_n ? ch_epoch : 'x;
    end
  end

  // Read lane_params.txt: lines of "key value".
  task automatic load_params(input string path, output bit ok);
    int fd;
    string line;
    string words[$];
    ok = 1;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      ok = 0;
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      longint value;
      if (is_blank_or_comment(line)) continue;
      split_words(line, words);
      if (words.size() != 2 || !parse_dec(words[1], value) || value < 0) begin
        fail($sformatf("%s cannot be parsed: %s", path, line));
        ok = 0;
        continue;
      end
      case (words[0])
        "reset_line": reset_line = value;
        "tail_clocks": tail_clocks = value;
        "watchdog_clocks": watchdog_clocks = value;
        default: begin
          fail($sformatf("%s has an unknown key: %s", path, line));
          ok = 0;
        end
      endcase
    end
    $fclose(fd);
  endtask

  // Read the register setup and the timed actions that the lane sees.
  task automatic load_ops(input string path, input bit timed, output bit ok);
    int fd;
    string line;
    string words[$];
    ok = 1;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      if (timed) return;
      fail($sformatf("cannot open %s", path));
      ok = 0;
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      longint value;
      string  op;
      if (is_blank_or_comment(line)) continue;
      split_words(line, words);
      op = "";
      if (timed) begin
        if (words.size() < 2 || !parse_dec(words[0], value)) begin
          fail($sformatf("%s cannot be parsed: %s", path, line));
          ok = 0;
          continue;
        end
        void'(words.pop_front());
      end
      foreach (words[k]) op = k == 0 ? words[k] : {op, " ", words[k]};
      if (timed) begin
        action_line.push_back(value);
        action_op.push_back(op);
      end else begin
        setup_ops.push_back(op);
      end
    end
    $fclose(fd);
  endtask

  // Apply one operation of setup.txt or actions.txt as the register block would.
  task automatic apply_op(input string op);
    string words[$];
    bit [255:0] wide;
    int address;
    bit [31:0] data;
    split_words(op, words);
    case (words[0])
      "W": begin
        if (words.size() != 3 || parse_hex(words[1], wide) == 0) begin
          fail($sformatf("operation cannot be parsed: %s", op));
          return;
        end
        address = int'(wide[15:0]) & 'hFFFC;
        if (parse_hex(words[2], wide) == 0) begin
          fail($sformatf("operation cannot be parsed: %s", op));
          return;
        end
        data = wide[31:0];
        write_register(address, data);
        @(posedge clk);
      end
      "P": begin
        if (words.size() != 4 || parse_hex(words[1], wide) == 0) begin
          fail($sformatf("operation cannot be parsed: %s", op));
          return;
        end
        address = int'(wide[15:0]) & 'hFFFC;
        if (address >= RegChBase && address < RegChBase + 16 * 64 && address % 16 == 'hC) begin
          wait_drained((address - RegChBase) / 16);
        end
      end
      "D": begin
        longint clocks;
        if (words.size() != 2 || !parse_dec(words[1], clocks)) begin
          fail($sformatf("operation cannot be parsed: %s", op));
          return;
        end
        repeat (int'(clocks)) @(posedge clk);
      end
      // reads, ring actions and checker actions do not reach the lane
      "R", "E", "S", "H", "A": ;
      default: fail($sformatf("operation cannot be parsed: %s", op));
    endcase
  endtask

  // Wait until the lane and the decoder model hold nothing of a disabled channel. The register
  // block also waits for the back end, so the wait lasts at least DrainClocks.
  task automatic wait_drained(input int channel);
    int local_channel;
    longint begin_clock;
    local_channel = channel - Lane * Channels;
    if (local_channel < 0 || local_channel >= Channels) return;
    begin_clock = cycle;
    repeat (DrainClocks) @(posedge clk);
    while (busy[local_channel] || u_dec.holds(
        local_channel
    )) begin
      @(posedge clk);
      if (cycle - begin_clock > 200000) begin
        fail($sformatf("channel %0d did not drain within 200000 clocks", channel));
        return;
      end
    end
  endtask

  task automatic write_register(input int address, input bit [31:0] data);
    if (address >= RegChBase && address < RegChBase + 16 * 64) begin
      int channel;
      int local_channel;
      channel = (address - RegChBase) / 16;
      local_channel = channel - Lane * Channels;
      if (local_channel < 0 || local_channel >= Channels) return;
      case ((address - RegChBase) % 16)
        0: begin
          if (data[0] && !ch_enable[local_channel]) begin
            ch_enable[local_channel] <= 1'b1;
          end else if (!data[0] && ch_enable[local_channel]) begin
            ch_enable[local_channel] <= 1'b0;
            ch_epoch[local_channel*2+:2] <= ch_epoch[local_channel*2+:2] + 2'd1;
          end
        end
        4: begin
          ch_step[local_channel*32+:32] <= data;
        end
        default: ;
      endcase
      return;
    end
    case (address)
      RegUwLo: uw[31:0] <= data;
      RegUwHi: uw[63:32] <= data;
      RegDetThr: det_thr <= data & 32'h0000_FFFF;
      RegDetFloor: det_floor <= data & 32'h0000_FFFF;
      RegHdrThr: hdr_thr <= data & 32'h0000_00FF;
      RegTimLoop: tim_loop <= data & 32'h001F_1F1F;
      RegCarLoop: car_loop <= data & 32'hFFFF_1F1F;
      RegAgc: agc <= data & 32'hFF1F_FFFF;
      RegLockThr: lock_thr <= data & 32'h0000_FFFF;
      RegPunct23: punct23 <= data & 32'h000F_FFFF;
      RegPunct34: punct34 <= data & 32'h000F_FFFF;
      default: ;
    endcase
  endtask

  // start flags in the first clock of an enable
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_q <= '0;
    else enable_q <= ch_enable;
  end

  assign ch_start = ch_enable & ~enable_q;

  task automatic reset_registers();
    ch_enable <= '0;
    ch_epoch  <= '0;
    ch_step   <= {Channels{StepReset}};
    uw        <= UwReset;
    det_thr   <= DetThrReset;
    det_floor <= DetFloorReset;
    hdr_thr   <= HdrThrReset;
    tim_loop  <= TimLoopReset;
    car_loop  <= CarLoopReset;
    agc       <= AgcReset;
    lock_thr  <= LockThrReset;
    punct23   <= Punct23Reset;
    punct34   <= Punct34Reset;
  endtask

  // Run the actions of actions.txt when the lane has passed their line.
  task automatic run_actions();
    foreach (action_op[k]) begin
      while (longint'(u_src.lines_done) < action_line[k] && !u_src.stop_request) @(posedge clk);
      if (u_src.stop_request) return;
      apply_op(action_op[k]);
    end
  endtask

  // Reset the lane between clock edges, with the register block.
  task automatic reset_lane();
    @(negedge clk);
    rst_n = 1'b0;
    reset_registers();
    repeat (ResetClocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One pass: setup, then the lane and its actions; a first pass stops at the reset line.
  task automatic run_pass(input bit reset_pass);
    foreach (setup_ops[k]) apply_op(setup_ops[k]);
    $display("lane tb: setup done at clock %0d, playing %0d lines", cycle, u_src.line_count());
    u_src.stop_request = 0;
    u_src.restart_spacing();
    fork
      u_src.play();
      run_actions();
      if (reset_pass) begin
        while (longint'(u_src.lines_done) < reset_line) @(posedge clk);
        u_src.stop_request = 1;
      end
    join
  endtask

  final if (cfg_fd != 0) $fclose(cfg_fd);

  // watchdog
  initial begin
    #1;
    while (watchdog_clocks == 0) @(posedge clk);
    while (cycle < watchdog_clocks) @(posedge clk);
    $fatal(1, "FAIL rb_lane_tb: watchdog after %0d clocks", cycle);
  end

  initial begin
    bit ok;
    bit ok_ops;
    bit ok_actions;
    rst_n = 1'b0;
    tb_errors = 0;
    reset_line = -1;
    tail_clocks = 4000;
    watchdog_clocks = 0;
    reset_registers();
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "FAIL rb_lane_tb: no +case");
    if (!$value$plusargs("out=%s", out_dir)) out_dir = case_dir;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("lane tb: case %s, seed %0d", case_dir, seed);
    cfg_fd = $fopen({out_dir, "/cfg.txt"}, "w");
    if (cfg_fd == 0) $fatal(1, "FAIL rb_lane_tb: cannot write to %s", out_dir);
    load_params({case_dir, "/lane_params.txt"}, ok);
    load_ops({case_dir, "/setup.txt"}, 0, ok_ops);
    load_ops({case_dir, "/actions.txt"}, 1, ok_actions);
    u_src.load({case_dir, "/lane0.txt"}, ok);
    if (!ok || !ok_ops || !ok_actions || total_errors() != 0) begin
      $fatal(1, "FAIL rb_lane_tb %s: the case cannot be read", case_dir);
    end
    if (watchdog_clocks == 0) watchdog_clocks = 100000 + 40 * u_src.line_count() + tail_clocks;

    // first pass up to the reset, then the whole case
    repeat (ResetClocks) @(negedge clk);
    rst_n = 1'b1;
    if (reset_line >= 0) begin
      run_pass(1);
      $display("lane tb: reset at line %0d, clock %0d", u_src.lines_done, cycle);
      reset_lane();
    end
    run_pass(0);
    repeat (int'(tail_clocks)) @(posedge clk);

    $display("lane tb: %0d samples, %0d chunks read (%0d words), %0d aborts, %0d clocks",
             u_src.samples, u_dec.chunks, u_dec.words, u_dec.aborts, cycle);
    if (total_errors() != 0) $fatal(1, "FAIL rb_lane_tb %s: %0d errors", case_dir, total_errors());
    $display("lane tb: simulation done, boundaries written to %s", out_dir);
    $finish;
  end

endmodule
