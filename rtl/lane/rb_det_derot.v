// Detector segment derotation
module rb_det_derot (
    input  wire        clk,
    input  wire        rd_valid_i,
    input  wire [ 4:0] rd_ch_i,
    input  wire        wr_valid_i,
    input  wire [ 4:0] wr_ch_i,
    input  wire [79:0] wr_seg_i,
    input  wire [19:0] wr_angle_i,
    output wire [20:0] c_re_o,
    output wire [20:0] c_im_o
);

  `include "rb_defs.vh"
  `include "rb_det_tables.vh"

  // segments, angles and sine table
  localparam SEGS = 4;
  localparam SEG_W = 10;
  localparam PAIR_W = 2 * SEG_W;
  localparam ANGLE_W = 20;
  localparam ROW_W = SEGS * PAIR_W + ANGLE_W;
  localparam TURN_W = ANGLE_W + 5;
  localparam INDEX_W = 9;
  localparam STEP_W = INDEX_W - 2;
  localparam TRIG_W = 12;
  localparam PROD_W = SEG_W + TRIG_W;
  localparam SUM_W = PROD_W + 1;
  localparam C_W = 21;
  localparam C_SHIFT = 2;
  localparam FACTOR_W = 7;
  localparam [4*FACTOR_W-1:0] TURN_FACTOR = {7'd17, 7'd49, 7'd81, 7'd113};

  // Segment j is turned by the 16-symbol angle times (56.5 - 16 j) / 16, which moves its
  // centre (symbol 16 j + 7.5 of the unique word) to the first header symbol. The factors
  // are kept in 1/32 so the products stay exact.
  // only the top bits of the turn address the table
  /* verilator lint_off UNUSEDSIGNAL */
  function [INDEX_W-1:0] turn_index;
    input [ANGLE_W-1:0] angle;
    input integer seg;
    reg [TURN_W-1:0] wide;
    reg [TURN_W-1:0] turn;
    begin
      wide = {{(TURN_W - ANGLE_W) {angle[ANGLE_W-1]}}, angle};
      turn = wide * TURN_FACTOR[seg*FACTOR_W+:FACTOR_W];
      turn_index = turn[TURN_W-1-:INDEX_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // cosine and sine of a nine-bit turn, each step sampled at its centre
  function [2*TRIG_W-1:0] cos_sin;
    input [INDEX_W-1:0] index;
    reg [STEP_W-1:0] step;
    reg [TRIG_W-1:0] near;
    reg [TRIG_W-1:0] far;
    begin
      step = index[STEP_W-1:0];
      near = rb_det_sine(step);
      far  = rb_det_sine(~step);
      case (index[INDEX_W-1:STEP_W])
        2'd0: cos_sin = {far, near};
        2'd1: cos_sin = {-near, far};
        2'd2: cos_sin = {-far, -near};
        default: cos_sin = {near, -far};
      endcase
    end
  endfunction

  wire [      ROW_W-1:0] rdata;

  reg  [SEGS*PAIR_W-1:0] seg_s2;
  reg  [    INDEX_W-1:0] index_s2[0:SEGS-1];
  reg  [SEGS*PAIR_W-1:0] seg_s3;
  reg  [     TRIG_W-1:0] cos_s3  [0:SEGS-1];
  reg  [     TRIG_W-1:0] sin_s3  [0:SEGS-1];
  reg  [     PROD_W-1:0] rc_s4   [0:SEGS-1];
  reg  [     PROD_W-1:0] rs_s4   [0:SEGS-1];
  reg  [     PROD_W-1:0] ic_s4   [0:SEGS-1];
  reg  [     PROD_W-1:0] is_s4   [0:SEGS-1];
  // the two lowest sum bits are dropped at the CORDIC input
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      SUM_W-1:0] c_re_s5;
  reg  [      SUM_W-1:0] c_im_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  // best segments and 16-symbol angle of each channel
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(ROW_W),
      .MACRO(1)
  ) u_ram (
      .clk        (clk),
      .ram_re_i   (rd_valid_i),
      .ram_raddr_i(rd_ch_i),
      .ram_rdata_o(rdata),
      .ram_we_i   (wr_valid_i),
      .ram_waddr_i(wr_ch_i),
      .ram_wdata_i({wr_angle_i, wr_seg_i})
  );

  // turn each segment centre to the header
  integer s;
  always @(posedge clk) begin
    seg_s2 <= rdata[SEGS*PAIR_W-1:0];
    for (s = 0; s < SEGS; s = s + 1) begin
      index_s2[s] <= turn_index(rdata[SEGS*PAIR_W+:ANGLE_W], s);
    end
  end

  // look up cosine and sine
  always @(posedge clk) begin
    seg_s3 <= seg_s2;
    for (s = 0; s < SEGS; s = s + 1) begin
      {cos_s3[s], sin_s3[s]} <= cos_sin(index_s2[s]);
    end
  end

  // rotate each segment
  genvar j;
  generate
    for (j = 0; j < SEGS; j = j + 1) begin : g_seg
      wire signed [ SEG_W-1:0] seg_re = seg_s3[j*PAIR_W+SEG_W+:SEG_W];
      wire signed [ SEG_W-1:0] seg_im = seg_s3[j*PAIR_W+:SEG_W];
      wire signed [TRIG_W-1:0] cos_j = cos_s3[j];
      wire signed [TRIG_W-1:0] sin_j = sin_s3[j];

      always @(posedge clk) begin
        rc_s4[j] <= seg_re * cos_j;
        rs_s4[j] <= seg_re * sin_j;
        ic_s4[j] <= seg_im * cos_j;
        is_s4[j] <= seg_im * sin_j;
      end
    end
  endgenerate

  // sum the turned segments
  function [SUM_W-1:0] widen;
    input [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    c_re_s5 <= widen(
        rc_s4[0]
    ) - widen(
        is_s4[0]
    ) + widen(
        rc_s4[1]
    ) - widen(
        is_s4[1]
    ) + widen(
        rc_s4[2]
    ) - widen(
        is_s4[2]
    ) + widen(
        rc_s4[3]
    ) - widen(
        is_s4[3]
    );
    c_im_s5 <= widen(
        rs_s4[0]
    ) + widen(
        ic_s4[0]
    ) + widen(
        rs_s4[1]
    ) + widen(
        ic_s4[1]
    ) + widen(
        rs_s4[2]
    ) + widen(
        ic_s4[2]
    ) + widen(
        rs_s4[3]
    ) + widen(
        ic_s4[3]
    );
  end

  assign c_re_o = c_re_s5[C_SHIFT+:C_W];
  assign c_im_o = c_im_s5[C_SHIFT+:C_W];

endmodule
