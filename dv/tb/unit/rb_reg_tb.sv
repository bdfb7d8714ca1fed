// Register block testbench
module rb_reg_tb;

  localparam int Ports = 9;
  localparam int Channels = 64;
  localparam int LaneChannels = 32;
  localparam int Counters = 10;
  localparam int Period = 2048;
  localparam int Periods = 8;
  localparam int DrainClocks = 4096;
  localparam longint WatchdogClocks = 200_000;
  localparam int MaxBitErrors = 512;
  localparam int MaxDropped = 7;
  localparam int MaxRecordAborts = 2;
  localparam logic [15:0] RegStatus = 16'h0004;
  localparam logic [15:0] RegRingCtrl = 16'h006C;
  localparam logic [15:0] RegRingCons = 16'h0074;
  localparam logic [15:0] StBase = 16'h2000;
  localparam int StStride = 64;

  // counter numbers
  localparam int Detected = 0;
  localparam int NoHeader = 1;
  localparam int Reserved = 2;
  localparam int Messages = 3;
  localparam int CrcFail = 4;
  localparam int BitErrors = 5;
  localparam int Dropped = 6;
  localparam int Aborted = 7;
  localparam int Overflow = 8;
  localparam int LockLoss = 9;

  // port numbers, as the top level connects them
  localparam int PortDetector0 = 0;
  localparam int PortHeader0 = 1;
  localparam int PortDetector1 = 2;
  localparam int PortHeader1 = 3;
  localparam int PortDecoder = 4;
  localparam int PortMessages = 5;
  localparam int PortCrcFail = 6;
  localparam int PortBitErrors = 7;
  localparam int PortRecords = 8;

  // clock, reset and watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogClocks)
      $fatal(1, "watchdog: run did not finish in %0d clocks", WatchdogClocks);
  end

  // APB and statistics ports
  wire  [         15:0] paddr;
  wire                  psel;
  wire                  penable;
  wire                  pwrite;
  wire  [         31:0] pwdata;
  wire  [         31:0] prdata;
  wire                  pready;
  wire                  pslverr;
  logic [    Ports-1:0] st_valid = '0;
  logic [  Ports*6-1:0] st_ch = '0;
  logic [  Ports*4-1:0] st_id = '0;
  logic [ Ports*16-1:0] st_inc = '0;
  wire                  ring_enable;
  wire                  ring_start;
  wire  [         15:0] ring_cons;

  rb_reg #(
      .ST_PORTS(Ports)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq_o               (),
      .rg_ch_enable_o      (),
      .rg_ch_start_o       (),
      .rg_ch_epoch_o       (),
      .rg_ch_step_o        (),
      .rg_ch_alarm_o       (),
      .rg_alarm_o          (),
      .rg_uw_o             (),
      .rg_det_thr_o        (),
      .rg_det_floor_o      (),
      .rg_hdr_thr_o        (),
      .rg_tim_loop_o       (),
      .rg_car_loop_o       (),
      .rg_agc_o            (),
      .rg_lock_thr_o       (),
      .rg_punct23_o        (),
      .rg_punct34_o        (),
      .rg_crc_poly_o       (),
      .rg_crc_degree_o     (),
      .rg_crc_reflect_o    (),
      .rg_crc_init_o       (),
      .rg_crc_xorout_o     (),
      .rg_ring_base_o      (),
      .rg_ring_size_o      (),
      .rg_ring_enable_o    (ring_enable),
      .rg_ring_start_o     (ring_start),
      .rg_ring_cons_o      (ring_cons),
      .rc_ring_prod_i      (16'd0),
      .rc_ring_fail_slot_i (16'd0),
      .rc_ring_fail_later_i(16'd0),
      .rc_ring_rsvd_i      (16'd0),
      .rc_ring_idle_i      (1'b1),
      .rc_ring_stopped_i   (1'b0),
      .rc_published_i      (1'b0),
      .rc_axi_err_i        (1'b0),
      .rc_drop_i           (1'b0),
      .ln_lane_err_i       (2'b00),
      .ln_hdr_err_i        (2'b00),
      .ln_overflow_i       (2'b00),
      .pa_alarm_set_i      (1'b0),
      .pa_alarm_ch_i       (6'd0),
      .busy_i              (64'd0),
      .st_valid_i          (st_valid),
      .st_ch_i             (st_ch),
      .st_id_i             (st_id),
      .st_inc_i            (st_inc)
  );

  rb_apb_master apb (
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

  // increments posted, by channel and counter
  longint posted[Channels][Counters];
  longint events_posted = 0;
  int errors = 0;
  bit start = 0;
  bit storm_done = 0;
  int storm_clock = 0;

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  typedef struct {
    bit valid;
    int channel;
    int counter;
    int amount;
  } event_t;

  // One event of a port at a clock of the period, or none. Every port runs at its peak from the
  // first clock of each period. A summing port serves its lowest channel and counter first, so
  // its events are posted from the highest down and the first one posted waits longest.
  function automatic event_t schedule(input int port, input int period, input int offset);
    event_t e;
    int lane_base;
    int header_ids[4];
    e.valid = 0;
    e.channel = 0;
    e.counter = 0;
    e.amount = 1;
    header_ids = '{LockLoss, Overflow, Reserved, NoHeader};
    lane_base = (port == PortDetector1 || port == PortHeader1) ? LaneChannels : 0;
    case (port)
      // one DETECTED a clock, each channel once a period
      PortDetector0, PortDetector1: begin
        if (offset < LaneChannels) begin
          e.valid = 1;
          e.channel = lane_base + LaneChannels - 1 - offset;
          e.counter = Detected;
        end
      end

      // one header counter a clock, each counter of a channel once a period
      PortHeader0, PortHeader1: begin
        if (offset < 4 * LaneChannels) begin
          e.valid = 1;
          e.channel = lane_base + LaneChannels - 1 - offset / 4;
          e.counter = header_ids[offset%4];
        end
      end

      // 64 abort markers a period, in odd periods two of a channel back to back
      PortDecoder: begin
        if (offset < Channels) begin
          e.valid = 1;
          e.channel = (period % 2 == 0) ? Channels - 1 - offset : Channels - 1 - offset / 2;
          e.counter = Aborted;
        end
      end

      // one message every 32 clocks, counted on all three parity ports in one clock
      PortMessages, PortCrcFail, PortBitErrors: begin
        if (offset % 32 == 0) begin
          e.valid = 1;
          e.channel = Channels - 1 - offset / 32;
          e.counter = port == PortMessages ? Messages : port == PortCrcFail ? CrcFail : BitErrors;
          if (port == PortBitErrors) e.amount = 1 + int'($urandom_range(MaxBitErrors - 1));
        end
      end

      // Two ring stops a period, each dropping up to 7 on every channel in 64 clocks. In odd
      // periods the first stop gives way to cut last records, which count ABORTED on the
      // decoder's channel of the same clock and land in the same sum.
      PortRecords: begin
        if (offset < Channels || (offset > Channels && offset <= 2 * Channels)) begin
          e.valid = 1;
          e.channel = Channels - 1 - (offset < Channels ? offset : offset - Channels - 1);
          e.counter = Dropped;
          e.amount = 1 + int'($urandom_range(MaxDropped - 1));
          if (period % 2 == 1 && offset < Channels) begin
            e.channel = Channels - 1 - offset / 2;
            e.counter = Aborted;
            e.amount = 1 + int'($urandom_range(MaxRecordAborts - 1));
          end
        end
      end
      default: ;
    endcase
    return e;
  endfunction

  // drive the ports and count what they post
  always @(posedge clk) begin
    logic [Ports-1:0] valid;
    logic [Ports*6-1:0] channel;
    logic [Ports*4-1:0] counter;
    logic [Ports*16-1:0] amount;
    valid = '0;
    channel = '0;
    counter = '0;
    amount = '0;
    if (start && !storm_done) begin
      for (int p = 0; p < Ports; p++) begin
        event_t e;
        e = schedule(p, storm_clock / Period, storm_clock % Period);
        if (e.valid) begin
          valid[p] = 1'b1;
          channel[p*6+:6] = 6'(e.channel);
          counter[p*4+:4] = 4'(e.counter);
          amount[p*16+:16] = 16'(e.amount);
          posted[e.channel][e.counter] += longint'(e.amount);
          events_posted++;
        end
      end
      if (storm_clock == Periods * Period - 1) storm_done <= 1;
      storm_clock <= storm_clock + 1;
    end
    st_valid <= valid;
    st_ch <= channel;
    st_id <= counter;
    st_inc <= amount;
  end

  // The records unit clears the ring at the edge that ends the start's clock, so the start must
  // come in the clock that the enable write completes, and the enable follows in the next.
  int ring_starts = 0;
  bit start_seen = 0;
  always @(posedge clk) begin
    if (rst_n && ring_start) begin
      ring_starts++;
      if (!(psel && penable && pready && pwrite && paddr == RegRingCtrl && pwdata[0]))
        fail("ring start outside the clock that its RING_CTRL write completes");
    end
    if (rst_n && start_seen && (!ring_enable || ring_cons != 16'h0))
      fail($sformatf("ring enable %0b and RING_CONS %0d in the clock after the start", ring_enable,
                     ring_cons));
    start_seen <= rst_n && ring_start;
  end

  // Restart the ring twice, each time with RING_CONS moved first, and read RING_CONS back.
  task automatic ring_restarts();
    bit [31:0] value;
    for (int n = 1; n <= 2; n++) begin
      apb.write(RegRingCtrl, 32'h0);
      apb.write(RegRingCons, 32'(2 + n));
      apb.write(RegRingCtrl, 32'h1);
      apb.read(RegRingCons, value);
      if (ring_starts != n) fail($sformatf("%0d ring starts after restart %0d", ring_starts, n));
      if (value != 32'h0) fail($sformatf("RING_CONS reads %0d after restart %0d", value, n));
      apb.read(RegRingCtrl, value);
      if (value != 32'h1) fail($sformatf("RING_CTRL reads 0x%08h after restart %0d", value, n));
    end
    $display("rb_reg_tb: ring restarted %0d times", ring_starts);
  endtask

  // Read counters at random while the ports post, so that every read takes the counter RAM from
  // the increments. A value read can hold only increments already posted.
  task automatic read_during_storm();
    int reads;
    reads = 0;
    while (!storm_done) begin
      int channel;
      int counter;
      bit [31:0] value;
      channel = $urandom_range(Channels - 1);
      counter = $urandom_range(Counters - 1);
      apb.read(StBase + 16'(StStride * channel + 4 * counter), value);
      if (longint'(value) > posted[channel][counter])
        fail($sformatf("channel %0d counter %0d read %0d during the run, only %0d posted", channel,
                       counter, value, posted[channel][counter]));
      reads++;
    end
    $display("rb_reg_tb: %0d counter reads during the run", reads);
  endtask

  initial begin
    foreach (posted[c, k]) posted[c][k] = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Read a counter as the first access after reset. It waits out the sweep and must read 0.
    begin
      bit [31:0] value;
      apb.read(StBase + 16'(StStride * 5 + 4 * 2), value);
      if (value != 32'h0)
        fail($sformatf("first access after reset read counter 2 of channel 5 as %0d", value));
      $display("rb_reg_tb: first access after reset, a counter read, done at clock %0d", cycle);
    end

    // wait for the sweep after reset
    apb.poll(RegStatus, 32'h1, 32'h1);
    $display("rb_reg_tb: counters swept at clock %0d", cycle);
    ring_restarts();

    // run every port at its peak, all starting together
    @(posedge clk);
    start = 1;
    fork
      read_during_storm();
      begin
        for (int n = 1; n <= Periods; n++) begin
          wait (storm_clock >= n * Period);
          $display("rb_reg_tb: period %0d of %0d posted, %0d events so far", n, Periods,
                   events_posted);
        end
      end
    join
    repeat (DrainClocks) @(posedge clk);

    // read and compare every counter
    for (int c = 0; c < Channels; c++) begin
      for (int k = 0; k < Counters; k++) begin
        bit [31:0] value;
        apb.read(StBase + 16'(StStride * c + 4 * k), value);
        if (longint'(value) != posted[c][k])
          fail($sformatf("channel %0d counter %0d reads %0d, %0d posted", c, k, value,
                         posted[c][k]));
      end
    end
    $display("rb_reg_tb: %0d counters read, %0d events posted", Channels * Counters,
             events_posted);

    if (apb.errors != 0) fail($sformatf("%0d APB errors", apb.errors));
    if (errors != 0) $fatal(1, "rb_reg_tb: %0d errors", errors);
    $display("PASS rb_reg");
    $finish;
  end

endmodule
