// CRC failure alarm windows
module rb_par_alarm (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  63:0] ch_start_i,
    input  wire [1023:0] ch_alarm_i,
    input  wire [  63:0] alarm_i,
    // one checked message
    input  wire          count_valid_i,
    input  wire [   5:0] count_ch_i,
    input  wire          count_fail_i,
    // result for that message, in the same clock
    output wire          alarm_set_o,
    output wire          alarm_o
);

  `include "rb_defs.vh"

  localparam CFG_W = 16;
  localparam COUNT_W = 8;
  localparam THR_LSB = 0;
  localparam WIN_LSB = 8;

  // window position and failures so far, per channel
  reg [COUNT_W-1:0] seen_q[0:RB_NUM_CH-1];
  reg [COUNT_W-1:0] failed_q[0:RB_NUM_CH-1];

  // look up the channel
  wire [CFG_W-1:0] cfg = ch_alarm_i[count_ch_i*CFG_W+:CFG_W];
  wire [COUNT_W-1:0] threshold = cfg[THR_LSB+:COUNT_W];
  wire [COUNT_W-1:0] window = (cfg[WIN_LSB+:COUNT_W] == 0) ? 1 : cfg[WIN_LSB+:COUNT_W];
  wire [COUNT_W-1:0] seen = seen_q[count_ch_i];
  wire [COUNT_W-1:0] failed = failed_q[count_ch_i];

  // count the message and close the window after W messages
  wire [COUNT_W-1:0] seen_next = seen + 1'b1;
  wire [COUNT_W-1:0] failed_next = failed + {{(COUNT_W - 1) {1'b0}}, count_fail_i};
  wire window_end = seen_next >= window;

  // The alarm is set by the failure that takes the count past T, once per window.
  wire crossing = count_valid_i && count_fail_i && failed == threshold;

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < RB_NUM_CH; c = c + 1) begin
        seen_q[c]   <= {COUNT_W{1'b0}};
        failed_q[c] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < RB_NUM_CH; c = c + 1) begin
        if (ch_start_i[c]) begin
          seen_q[c]   <= {COUNT_W{1'b0}};
          failed_q[c] <= {COUNT_W{1'b0}};
        end else if (count_valid_i && count_ch_i == c[RB_CH_W-1:0]) begin
          seen_q[c]   <= window_end ? {COUNT_W{1'b0}} : seen_next;
          failed_q[c] <= window_end ? {COUNT_W{1'b0}} : failed_next;
        end
      end
    end
  end

  assign alarm_set_o = crossing;
  assign alarm_o     = alarm_i[count_ch_i] || crossing;

endmodule
