// Record queue
module rb_rec_queue #(
    parameter DEPTH = 2,
    parameter WIDTH = 448,
    parameter CH_W = 6,
    parameter CHANNELS = 64
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [  CHANNELS-1:0] ch_enable_i,
    input  wire                  flush_i,
    input  wire                  push_i,
    input  wire [     WIDTH-1:0] push_data_i,
    input  wire [      CH_W-1:0] push_ch_i,
    input  wire                  push_last_i,
    input  wire                  launch_i,
    output wire                  head_valid_o,
    output wire                  head_killed_o,
    output wire [     WIDTH-1:0] head_data_o,
    output wire [      CH_W-1:0] head_ch_o,
    output wire                  head_last_o,
    output wire                  discard_o,
    output wire                  full_o,
    output wire                  empty_o,
    output wire [     DEPTH-1:0] entry_live_o,
    output wire [DEPTH*CH_W-1:0] entry_ch_o,
    output wire [     DEPTH-1:0] entry_last_o,
    output wire [     DEPTH-1:0] entry_cut_o,
    output wire [  CHANNELS-1:0] busy_o
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg [WIDTH-1:0] data_q[0:DEPTH-1];
  reg [DEPTH*CH_W-1:0] ch_q;
  reg [DEPTH-1:0] valid_q;
  reg [DEPTH-1:0] last_q;
  reg [DEPTH-1:0] killed_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] wr_ptr_q;

  reg [DEPTH-1:0] killed_now;
  reg [DEPTH-1:0] settle;
  reg [CHANNELS-1:0] busy;
  integer e;
  integer c;

  // An entry whose channel is disabled in this clock is already dead, so the launch never sees a
  // record in the first clock of a disable.
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      killed_now[e] = killed_q[e] || !ch_enable_i[ch_q[e*CH_W+:CH_W]];
    end
  end

  wire head_valid = valid_q[rd_ptr_q];
  wire head_killed = killed_now[rd_ptr_q];
  wire discard = head_valid && head_killed && !flush_i;
  wire pop = launch_i || discard;

  // mark the last records that leave dead, by a discard or a flush
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      settle[e] = valid_q[e] && last_q[e] && killed_now[e] &&
          (flush_i || (discard && (rd_ptr_q == e[PTR_W-1:0])));
    end
  end

  // store record images
  always @(posedge clk) begin
    if (push_i) begin
      data_q[wr_ptr_q] <= push_data_i;
    end
  end

  // track entries, and kill those whose channel is disabled while they wait
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_q     <= {(DEPTH * CH_W) {1'b0}};
      valid_q  <= {DEPTH{1'b0}};
      last_q   <= {DEPTH{1'b0}};
      killed_q <= {DEPTH{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
    end else if (flush_i) begin
      valid_q  <= {DEPTH{1'b0}};
      killed_q <= {DEPTH{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
    end else begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (valid_q[e] && !ch_enable_i[ch_q[e*CH_W+:CH_W]]) begin
          killed_q[e] <= 1'b1;
        end
      end
      if (pop) begin
        valid_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_i) begin
        valid_q[wr_ptr_q] <= 1'b1;
        killed_q[wr_ptr_q] <= 1'b0;
        last_q[wr_ptr_q] <= push_last_i;
        ch_q[wr_ptr_q*CH_W+:CH_W] <= push_ch_i;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
    end
  end

  // mark the channels of waiting records
  always @(*) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      busy[c] = 1'b0;
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (valid_q[e] && (ch_q[e*CH_W+:CH_W] == c[CH_W-1:0])) begin
          busy[c] = 1'b1;
        end
      end
    end
  end

  assign head_valid_o  = head_valid;
  assign head_killed_o = head_killed;
  assign head_data_o   = data_q[rd_ptr_q];
  assign head_ch_o     = ch_q[rd_ptr_q*CH_W+:CH_W];
  assign head_last_o   = last_q[rd_ptr_q];
  assign discard_o     = discard;
  assign full_o        = valid_q[wr_ptr_q];
  assign empty_o       = !(|valid_q);
  assign entry_live_o  = valid_q & ~killed_q;
  assign entry_ch_o    = ch_q;
  assign entry_last_o  = last_q;
  assign entry_cut_o   = settle;
  assign busy_o        = busy;

endmodule
