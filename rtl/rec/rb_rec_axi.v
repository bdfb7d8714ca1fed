// Ring AXI4 write manager
module rb_rec_axi #(
    parameter CHANNELS = 64,
    parameter CH_W = 6,
    parameter RING_W = 16,
    parameter ADDR_W = 40,
    parameter DATA_W = 128,
    parameter REC_W = 512,
    parameter SEQ_LSB = 320,
    parameter SEQ_W = 32,
    parameter MAX_OUT = 4,
    parameter OUT_W = 3,
    parameter PEND_W = 3
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [         ADDR_W-1:6] rg_ring_base_i,
    input  wire [         RING_W-1:0] rg_ring_size_i,
    input  wire                       rg_ring_enable_i,
    input  wire                       rg_ring_start_i,
    input  wire                       stop_proc_i,
    input  wire                       q_valid_i,
    input  wire                       q_killed_i,
    input  wire [           CH_W-1:0] q_ch_i,
    input  wire                       q_last_i,
    input  wire [          REC_W-1:0] q_record_i,
    output wire                       launch_o,
    output wire [                3:0] m_axi_awid,
    output wire [         ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [         DATA_W-1:0] m_axi_wdata,
    output wire [       DATA_W/8-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [         RING_W-1:0] prod_o,
    output wire [         RING_W-1:0] fail_slot_o,
    output wire [         RING_W-1:0] fail_later_o,
    output wire                       stopped_o,
    output wire                       publish_o,
    output wire                       b_error_o,
    output wire [          OUT_W-1:0] outstanding_o,
    output wire                       published_o,
    output wire                       axi_err_o,
    output wire [CHANNELS*PEND_W-1:0] drop_add_o,
    output wire [       CHANNELS-1:0] busy_o
);

  localparam BEATS = REC_W / DATA_W;
  localparam BEAT_W = $clog2(BEATS);  // BEATS is a power of two
  localparam SLOT_PTR_W = $clog2(MAX_OUT);
  localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};
  localparam [OUT_W-1:0] OUT_LIMIT = MAX_OUT;
  localparam [7:0] AXI_LEN = {{(8 - BEAT_W) {1'b0}}, LAST_BEAT};
  localparam [2:0] AXI_SIZE_16 = 3'd4;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE_BUFFERABLE = 4'b0011;

  reg                           alive_q;
  reg                           awvalid_q;
  reg     [         ADDR_W-1:0] awaddr_q;
  reg                           w_busy_q;
  reg     [         BEAT_W-1:0] beat_q;
  reg     [          REC_W-1:0] wbuf_q;
  reg     [         RING_W-1:0] slot_q;
  reg     [         RING_W-1:0] prod_q;
  reg     [          SEQ_W-1:0] issued_q;
  reg     [          OUT_W-1:0] out_q;
  reg                           stopped_q;
  reg     [         RING_W-1:0] fail_slot_q;
  reg     [         RING_W-1:0] fail_later_q;
  reg                           published_pulse_q;
  reg                           axi_err_q;
  reg     [   MAX_OUT*CH_W-1:0] out_ch_q;
  reg     [        MAX_OUT-1:0] out_valid_q;
  reg     [        MAX_OUT-1:0] out_last_q;
  reg     [     SLOT_PTR_W-1:0] out_wr_q;
  reg     [     SLOT_PTR_W-1:0] out_rd_q;
  reg     [       CHANNELS-1:0] busy;
  reg     [CHANNELS*PEND_W-1:0] drop_add;

  wire                          b_fire;
  wire                          b_ok;
  wire                          b_error;
  wire                          publish;
  wire                          launch;
  wire                          w_fire;
  wire    [          SEQ_W-1:0] seq;
  wire    [          REC_W-1:0] record;
  wire    [         RING_W-1:0] slot_inc;
  wire    [         RING_W-1:0] prod_inc;
  wire                          unused_okay_kind = m_axi_bresp[0];
  wire                          unused_seq_field = |q_record_i[SEQ_LSB+:SEQ_W];
  integer                       c;
  integer                       k;

  // responses
  assign b_fire = m_axi_bvalid && alive_q;
  assign b_ok = !m_axi_bresp[1];
  assign b_error = b_fire && !b_ok;
  assign publish = b_fire && b_ok && !stopped_q;

  // An error response in this clock already blocks the launch, so no write starts after it.
  assign launch = q_valid_i && !q_killed_i && rg_ring_enable_i && !stopped_q && !stop_proc_i &&
      !b_error && (out_q != OUT_LIMIT) && !w_busy_q && !awvalid_q;

  // every issued write takes a sequence number, published or not
  assign seq = issued_q;
  assign record = {q_record_i[REC_W-1:SEQ_LSB+SEQ_W], seq, q_record_i[SEQ_LSB-1:0]};
  assign w_fire = w_busy_q && m_axi_wready;
  assign slot_inc = slot_q + 1'b1;
  assign prod_inc = prod_q + 1'b1;

  // address and data of the launched record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q   <= 1'b0;
      awvalid_q <= 1'b0;
      awaddr_q  <= {ADDR_W{1'b0}};
      w_busy_q  <= 1'b0;
      beat_q    <= {BEAT_W{1'b0}};
    end else begin
      alive_q <= 1'b1;
      if (launch) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= {rg_ring_base_i + {{(ADDR_W - 6 - RING_W) {1'b0}}, slot_q}, 6'b000000};
      end else if (m_axi_awready) begin
        awvalid_q <= 1'b0;
      end
      if (launch) begin
        w_busy_q <= 1'b1;
        beat_q   <= {BEAT_W{1'b0}};
      end else if (w_fire) begin
        w_busy_q <= (beat_q != LAST_BEAT);
        beat_q   <= beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      wbuf_q <= record;
    end else if (w_fire) begin
      wbuf_q <= {{DATA_W{1'b0}}, wbuf_q[REC_W-1:DATA_W]};
    end
  end

  // slots, producer index and failure report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q            <= {RING_W{1'b0}};
      prod_q            <= {RING_W{1'b0}};
      issued_q          <= {SEQ_W{1'b0}};
      out_q             <= {OUT_W{1'b0}};
      stopped_q         <= 1'b0;
      fail_slot_q       <= {RING_W{1'b0}};
      fail_later_q      <= {RING_W{1'b0}};
      published_pulse_q <= 1'b0;
      axi_err_q         <= 1'b0;
    end else begin
      published_pulse_q <= publish;
      axi_err_q         <= b_error;
      out_q             <= out_q + {{(OUT_W - 1) {1'b0}}, launch} - {{(OUT_W - 1) {1'b0}}, b_fire};
      if (launch) begin
        issued_q <= issued_q + 1'b1;
      end
      if (rg_ring_start_i) begin
        slot_q       <= {RING_W{1'b0}};
        prod_q       <= {RING_W{1'b0}};
        stopped_q    <= 1'b0;
        fail_slot_q  <= {RING_W{1'b0}};
        fail_later_q <= {RING_W{1'b0}};
      end else begin
        if (launch) begin
          slot_q <= (slot_inc == rg_ring_size_i) ? {RING_W{1'b0}} : slot_inc;
        end
        if (publish) begin
          prod_q <= (prod_inc == rg_ring_size_i) ? {RING_W{1'b0}} : prod_inc;
        end
        if (b_error && !stopped_q) begin
          stopped_q    <= 1'b1;
          fail_slot_q  <= prod_q;
          fail_later_q <= {RING_W{1'b0}};
        end
        if (b_fire && b_ok && stopped_q && (fail_later_q != {RING_W{1'b1}})) begin
          fail_later_q <= fail_later_q + 1'b1;
        end
      end
    end
  end

  // channels of outstanding records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ch_q    <= {(MAX_OUT * CH_W) {1'b0}};
      out_valid_q <= {MAX_OUT{1'b0}};
      out_last_q  <= {MAX_OUT{1'b0}};
      out_wr_q    <= {SLOT_PTR_W{1'b0}};
      out_rd_q    <= {SLOT_PTR_W{1'b0}};
    end else begin
      if (b_fire) begin
        out_valid_q[out_rd_q] <= 1'b0;
        out_rd_q <= out_rd_q + 1'b1;
      end
      if (launch) begin
        out_valid_q[out_wr_q] <= 1'b1;
        out_last_q[out_wr_q] <= q_last_i;
        out_ch_q[out_wr_q*CH_W+:CH_W] <= q_ch_i;
        out_wr_q <= out_wr_q + 1'b1;
      end
    end
  end

  always @(*) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      busy[c] = 1'b0;
      for (k = 0; k < MAX_OUT; k = k + 1) begin
        if (out_valid_q[k] && (out_ch_q[k*CH_W+:CH_W] == c[CH_W-1:0])) begin
          busy[c] = 1'b1;
        end
      end
    end
  end

  // At the first error response, every burst that ends in the failed write or a later one
  // will never publish its last record. Bursts still short of their last record count at the stop.
  always @(*) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      drop_add[c*PEND_W+:PEND_W] = {PEND_W{1'b0}};
      for (k = 0; k < MAX_OUT; k = k + 1) begin
        if (b_error && !stopped_q && out_valid_q[k] && out_last_q[k] &&
            (out_ch_q[k*CH_W+:CH_W] == c[CH_W-1:0])) begin
          drop_add[c*PEND_W+:PEND_W] = drop_add[c*PEND_W+:PEND_W] + 1'b1;
        end
      end
    end
  end

  assign launch_o      = launch;
  assign m_axi_awid    = 4'h0;
  assign m_axi_awaddr  = awaddr_q;
  assign m_axi_awlen   = AXI_LEN;
  assign m_axi_awsize  = AXI_SIZE_16;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_BUFFERABLE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = awvalid_q;
  assign m_axi_wdata   = wbuf_q[DATA_W-1:0];
  assign m_axi_wstrb   = {(DATA_W / 8) {1'b1}};
  assign m_axi_wlast   = (beat_q == LAST_BEAT);
  assign m_axi_wvalid  = w_busy_q;
  assign m_axi_bready  = alive_q;
  assign prod_o        = prod_q;
  assign fail_slot_o   = fail_slot_q;
  assign fail_later_o  = fail_later_q;
  assign stopped_o     = stopped_q;
  assign publish_o     = publish;
  assign b_error_o     = b_error;
  assign outstanding_o = out_q;
  assign published_o   = published_pulse_q;
  assign axi_err_o     = axi_err_q;
  assign drop_add_o    = drop_add;
  assign busy_o        = busy;

endmodule
