// Detector fractional timing
module rb_det_frac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid_i,
    input  wire [ 4:0] in_ch_i,
    input  wire [21:0] in_before_i,
    input  wire [21:0] in_peak_i,
    input  wire [21:0] in_after_i,
    input  wire        rd_valid_i,
    input  wire [ 4:0] rd_ch_i,
    output wire [ 7:0] rd_frac_o
);

  `include "rb_defs.vh"
  `include "rb_det_tables.vh"

  // magnitudes, quotient and remainder
  localparam MAG_W = 22;
  localparam NUM_W = MAG_W + 1;
  localparam DEN_W = MAG_W + 2;
  localparam REM_W = 32;
  localparam Q_W = 7;
  localparam [Q_W-1:0] Q_FULL = 7'd64;

  wire signed [    NUM_W-1:0] num;
  wire signed [    DEN_W-1:0] den;
  wire        [    NUM_W-1:0] num_abs;
  wire                        saturate;

  reg         [        Q_W:0] valid_q;
  reg         [ RB_LCH_W-1:0] ch_q     [0:Q_W];
  reg         [    REM_W-1:0] rem_q    [0:Q_W];
  reg         [    REM_W-1:0] div_q    [0:Q_W];
  reg         [      Q_W-1:0] quo_q    [0:Q_W];
  reg         [        Q_W:0] neg_q;
  reg         [        Q_W:0] sat_q;

  wire        [      Q_W-1:0] quotient;
  wire        [      Q_W-1:0] offset;
  wire        [RB_FRAC_W-1:0] frac;

  // vertex of the parabola through before, peak and after
  assign num = {1'b0, in_after_i} - {1'b0, in_before_i};
  assign den = {1'b0, in_peak_i, 1'b0} - {2'b00, in_before_i} - {2'b00, in_after_i};
  assign num_abs = num[NUM_W-1] ? -num : num;
  assign saturate = den[DEN_W-1] || (den == 0) || ({1'b0, num_abs} >= den);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {(Q_W + 1) {1'b0}};
    end else begin
      valid_q <= {valid_q[Q_W-1:0], in_valid_i};
    end
  end

  // set up the rounded division 64 |num| / den
  always @(posedge clk) begin
    ch_q[0]  <= in_ch_i;
    rem_q[0] <= {{(REM_W - NUM_W - 7) {1'b0}}, num_abs, 7'd0} + {{(REM_W - DEN_W) {1'b0}}, den};
    div_q[0] <= {{(REM_W - DEN_W - 1) {1'b0}}, den, 1'b0};
    quo_q[0] <= {Q_W{1'b0}};
    neg_q[0] <= num[NUM_W-1];
    sat_q[0] <= saturate;
  end

  // one quotient bit a stage
  genvar b;
  generate
    for (b = 0; b < Q_W; b = b + 1) begin : g_bit
      localparam SHIFT = Q_W - 1 - b;
      wire [REM_W-1:0] trial = div_q[b] << SHIFT;
      wire             fits = (rem_q[b] >= trial);

      always @(posedge clk) begin
        ch_q[b+1]  <= ch_q[b];
        div_q[b+1] <= div_q[b];
        neg_q[b+1] <= neg_q[b];
        sat_q[b+1] <= sat_q[b];
        rem_q[b+1] <= fits ? rem_q[b] - trial : rem_q[b];
        quo_q[b+1] <= quo_q[b] | ({{(Q_W - 1) {1'b0}}, fits} << SHIFT);
      end
    end
  endgenerate

  // map the parabola vertex through the pulse shape
  assign quotient = sat_q[Q_W] ? Q_FULL : quo_q[Q_W];
  assign offset = rb_det_tcorr(quotient);
  assign frac = neg_q[Q_W] ? -{1'b0, offset} : {1'b0, offset};

  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(RB_FRAC_W)
  ) u_ram (
      .clk        (clk),
      .ram_re_i   (rd_valid_i),
      .ram_raddr_i(rd_ch_i),
      .ram_rdata_o(rd_frac_o),
      .ram_we_i   (valid_q[Q_W]),
      .ram_waddr_i(ch_q[Q_W]),
      .ram_wdata_i(frac)
  );

endmodule
