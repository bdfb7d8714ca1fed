// Symmetric tap fold
module rb_tim_fold #(
    parameter TAPS  = 33,
    parameter SMP_W = 12
) (
    input  wire                            clk,
    input  wire [        TAPS*2*SMP_W-1:0] fd_win_i,
    output wire [(TAPS/2+1)*(SMP_W+1)-1:0] fd_pre_i_o,
    output wire [(TAPS/2+1)*(SMP_W+1)-1:0] fd_pre_q_o
);

  localparam PAIR_W = 2 * SMP_W;
  localparam UNIQ = TAPS / 2 + 1;
  localparam CENTRE = TAPS / 2;
  localparam PRE_W = SMP_W + 1;

  reg [UNIQ*PRE_W-1:0] pre_i_q;
  reg [UNIQ*PRE_W-1:0] pre_q_q;

  // add the near and far sample of each pair, sign-extend the centre
  genvar k;
  generate
    for (k = 0; k < UNIQ; k = k + 1) begin : g_fold
      localparam FAR = TAPS - 1 - k;
      wire signed [SMP_W-1:0] near_i = fd_win_i[k*PAIR_W+:SMP_W];
      wire signed [SMP_W-1:0] near_q = fd_win_i[k*PAIR_W+SMP_W+:SMP_W];
      if (k == CENTRE) begin : g_centre
        always @(posedge clk) begin
          pre_i_q[k*PRE_W+:PRE_W] <= {near_i[SMP_W-1], near_i};
          pre_q_q[k*PRE_W+:PRE_W] <= {near_q[SMP_W-1], near_q};
        end
      end else begin : g_pair
        wire signed [SMP_W-1:0] far_i = fd_win_i[FAR*PAIR_W+:SMP_W];
        wire signed [SMP_W-1:0] far_q = fd_win_i[FAR*PAIR_W+SMP_W+:SMP_W];
        always @(posedge clk) begin
          pre_i_q[k*PRE_W+:PRE_W] <= near_i + far_i;
          pre_q_q[k*PRE_W+:PRE_W] <= near_q + far_q;
        end
      end
    end
  endgenerate

  assign fd_pre_i_o = pre_i_q;
  assign fd_pre_q_o = pre_q_q;

endmodule
