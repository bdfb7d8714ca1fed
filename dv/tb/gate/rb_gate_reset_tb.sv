// Reset from unknown state
module rb_gate_reset_tb;

  localparam int HalfPeriodPs = 1389;
  localparam int ResetClocks = 20;
  localparam int WatchClocks = 3000;
  localparam int ControlCount = 8;

  logic         clk;
  logic         rst_n;

  logic         s0_axis_tready;
  logic         s1_axis_tready;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic [  3:0] m_axi_awid;
  logic [ 39:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_bready;
  logic         irq;

  logic [ControlCount-1:0] control;
  string control_names[ControlCount] = '{
      "s0_axis_tready",
      "s1_axis_tready",
      "pready",
      "pslverr",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "irq"
  };
  int unknown_clocks[ControlCount];
  int first_unknown[ControlCount];
  int errors = 0;

  // Every input is held idle and known, so any unknown output comes from the design's own state.
  rb_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_axis_tvalid(1'b0),
      .s0_axis_tready(s0_axis_tready),
      .s0_axis_tdata (32'd0),
      .s0_axis_tuser (8'd0),
      .s1_axis_tvalid(1'b0),
      .s1_axis_tready(s1_axis_tready),
      .s1_axis_tdata (32'd0),
      .s1_axis_tuser (8'd0),
      .paddr         (16'd0),
      .psel          (1'b0),
      .penable       (1'b0),
      .pwrite        (1'b0),
      .pwdata        (32'd0),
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
      .m_axi_awready (1'b0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     (4'd0),
      .m_axi_bresp   (2'd0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .station_time  (64'd0),
      .irq           (irq)
  );

  assign control = {
    irq, m_axi_bready, m_axi_wvalid, m_axi_awvalid, pslverr, pready, s1_axis_tready, s0_axis_tready
  };

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  // Count unknown control outputs after reset
  task automatic sample(input int clock_index);
    for (int index = 0; index < ControlCount; index++) begin
      if ($isunknown(control[index])) begin
        if (unknown_clocks[index] == 0) first_unknown[index] = clock_index;
        unknown_clocks[index]++;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    for (int index = 0; index < ControlCount; index++) begin
      unknown_clocks[index] = 0;
      first_unknown[index]  = -1;
    end

    // Hold reset from the first edge
    $display("rb_gate_reset_tb: reset held for %0d clocks", ResetClocks);
    repeat (ResetClocks) @(posedge clk);
    #(HalfPeriodPs / 2);
    rst_n = 1'b1;

    // Watch the control outputs after release
    $display("rb_gate_reset_tb: reset released, watching %0d clocks", WatchClocks);
    for (int clock_index = 0; clock_index < WatchClocks; clock_index++) begin
      @(negedge clk);
      sample(clock_index);
      if (clock_index % 1000 == 999) $display("rb_gate_reset_tb: %0d clocks", clock_index + 1);
    end

    // Report each output
    for (int index = 0; index < ControlCount; index++) begin
      if (unknown_clocks[index] != 0) begin
        $error("rb_gate_reset_tb: %s unknown in %0d clocks, first at clock %0d after release",
               control_names[index], unknown_clocks[index], first_unknown[index]);
        errors++;
      end else begin
        $display("rb_gate_reset_tb: %s known in every clock, ends at %b", control_names[index],
                 control[index]);
      end
    end

    if (errors == 0) $display("PASS rb_gate_reset_tb");
    else $display("FAIL rb_gate_reset_tb: %0d control outputs unknown after reset", errors);
    $finish;
  end

endmodule
