// Detector sample history
module rb_det_hist (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] rg_ch_start_i,
    input  wire         in_valid_i,
    input  wire [  4:0] in_ch_i,
    input  wire         in_phase_i,
    input  wire [ 11:0] in_i_i,
    input  wire [ 11:0] in_q_i,
    output wire [639:0] win_o,
    output wire [ 15:0] energy_o,
    output wire [ 24:0] quartic_o,
    output wire         full_o
);

  `include "rb_defs.vh"

  // quantized rail, stored sample and window
  localparam Q_W = 5;
  localparam SMP_W = 2 * Q_W;
  localparam HIST = RB_UW_LEN - 1;
  localparam WIN_W = RB_UW_LEN * SMP_W;
  localparam HIST_W = HIST * SMP_W;
  localparam ROUND = 64;

  // moving sums of the stored samples
  localparam POW_W = 10;
  localparam POW2_W = 19;
  localparam ENERGY_W = 16;
  localparam HIST_ENERGY_W = 15;
  localparam QUARTIC_W = 25;
  localparam HIST_QUARTIC_W = 24;
  localparam FILL_W = 6;
  localparam [FILL_W-1:0] FILL_FULL = 6'd63;

  // row fields
  localparam ROW_ENERGY = HIST_W;
  localparam ROW_QUARTIC = ROW_ENERGY + HIST_ENERGY_W;
  localparam ROW_FILL = ROW_QUARTIC + HIST_QUARTIC_W;
  localparam ROW_W = ROW_FILL + FILL_W;
  localparam ROWS = 2 * RB_LANE_CH;
  localparam ROW_ADDR_W = RB_LCH_W + 1;

  // round to five bits and saturate
  function [Q_W-1:0] quantize;
    input [RB_MF_W-1:0] value;
    reg [RB_MF_W-1:0] rounded;
    begin
      rounded = $signed(value) + ROUND;
      if (!value[RB_MF_W-1] && rounded[RB_MF_W-1]) begin
        quantize = {1'b0, {(Q_W - 1) {1'b1}}};
      end else begin
        quantize = rounded[RB_MF_W-1-:Q_W];
      end
    end
  endfunction

  // power of one stored sample
  function [POW_W-1:0] power;
    input [SMP_W-1:0] sample;
    reg signed [Q_W-1:0] re;
    reg signed [Q_W-1:0] im;
    begin
      re = sample[SMP_W-1:Q_W];
      im = sample[Q_W-1:0];
      power = re * re + im * im;
    end
  endfunction

  reg  [          ROWS-1:0] first_q;
  wire [    ROW_ADDR_W-1:0] raddr;
  wire [         ROW_W-1:0] rdata;
  wire [         ROW_W-1:0] row;

  reg                       valid_s1;
  reg                       first_s1;
  reg  [    ROW_ADDR_W-1:0] addr_s1;
  reg  [         SMP_W-1:0] new_s1;

  reg                       valid_s2;
  reg  [    ROW_ADDR_W-1:0] addr_s2;
  reg  [         WIN_W-1:0] win_s2;
  reg  [ HIST_ENERGY_W-1:0] hist_energy_s2;
  reg  [HIST_QUARTIC_W-1:0] hist_quartic_s2;
  reg  [        FILL_W-1:0] fill_s2;
  reg  [         POW_W-1:0] pow_new_s2;
  reg  [         POW_W-1:0] pow_old_s2;
  reg  [        POW2_W-1:0] pow2_new_s2;
  reg  [        POW2_W-1:0] pow2_old_s2;

  wire [      ENERGY_W-1:0] energy_s2;
  wire [     QUARTIC_W-1:0] quartic_s2;
  wire [ HIST_ENERGY_W-1:0] next_energy_s2;
  wire [HIST_QUARTIC_W-1:0] next_quartic_s2;
  wire [        FILL_W-1:0] next_fill_s2;
  wire [         ROW_W-1:0] wdata;

  reg  [      ENERGY_W-1:0] energy_s3;
  reg  [     QUARTIC_W-1:0] quartic_s3;
  reg                       full_s3;

  assign raddr = {in_ch_i, in_phase_i};

  // first visit of each row after a start
  integer r;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= {ROWS{1'b1}};
    end else begin
      for (r = 0; r < ROWS; r = r + 1) begin
        if (rg_ch_start_i[r/2]) begin
          first_q[r] <= 1'b1;
        end else if (in_valid_i && raddr == r[ROW_ADDR_W-1:0]) begin
          first_q[r] <= 1'b0;
        end
      end
    end
  end

  // read the row and quantize the new sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid_i;
    end
  end

  always @(posedge clk) begin
    first_s1 <= first_q[raddr];
    addr_s1  <= raddr;
    new_s1   <= {quantize(in_i_i), quantize(in_q_i)};
  end

  rb_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk        (clk),
      .ram_re_i   (in_valid_i),
      .ram_raddr_i(raddr),
      .ram_rdata_o(rdata),
      .ram_we_i   (valid_s2),
      .ram_waddr_i(addr_s2),
      .ram_wdata_i(wdata)
  );

  assign row = first_s1 ? {ROW_W{1'b0}} : rdata;

  // form the window, oldest sample first
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    addr_s2 <= addr_s1;
    for (k = 0; k < HIST; k = k + 1) begin
      win_s2[k*SMP_W+:SMP_W] <= row[(HIST-1-k)*SMP_W+:SMP_W];
    end
    win_s2[HIST*SMP_W+:SMP_W] <= new_s1;
    hist_energy_s2 <= row[ROW_ENERGY+:HIST_ENERGY_W];
    hist_quartic_s2 <= row[ROW_QUARTIC+:HIST_QUARTIC_W];
    fill_s2 <= row[ROW_FILL+:FILL_W];
    pow_new_s2 <= power(new_s1);
    pow_old_s2 <= power(row[(HIST-1)*SMP_W+:SMP_W]);
    pow2_new_s2 <= power(new_s1) * power(new_s1);
    pow2_old_s2 <= power(row[(HIST-1)*SMP_W+:SMP_W]) * power(row[(HIST-1)*SMP_W+:SMP_W]);
  end

  // Update the moving sums and write the row back. The sums add and drop the same integers,
  // so they never drift from the stored samples.
  assign energy_s2 = hist_energy_s2 + {{(ENERGY_W - POW_W) {1'b0}}, pow_new_s2};
  assign quartic_s2 = hist_quartic_s2 + {{(QUARTIC_W - POW2_W) {1'b0}}, pow2_new_s2};
  assign next_energy_s2 = energy_s2[HIST_ENERGY_W-1:0] - {{(HIST_ENERGY_W - POW_W) {1'b0}}, pow_old_s2};
  assign next_quartic_s2 = quartic_s2[HIST_QUARTIC_W-1:0]
      - {{(HIST_QUARTIC_W - POW2_W) {1'b0}}, pow2_old_s2};
  assign next_fill_s2 = (fill_s2 == FILL_FULL) ? FILL_FULL : fill_s2 + 1'b1;

  genvar m;
  generate
    for (m = 0; m < HIST; m = m + 1) begin : g_row
      assign wdata[m*SMP_W+:SMP_W] = win_s2[(HIST-m)*SMP_W+:SMP_W];
    end
  endgenerate
  assign wdata[ROW_ENERGY+:HIST_ENERGY_W] = next_energy_s2;
  assign wdata[ROW_QUARTIC+:HIST_QUARTIC_W] = next_quartic_s2;
  assign wdata[ROW_FILL+:FILL_W] = next_fill_s2;

  always @(posedge clk) begin
    energy_s3  <= energy_s2;
    quartic_s3 <= quartic_s2;
    full_s3    <= (fill_s2 == FILL_FULL);
  end

  assign win_o     = win_s2;
  assign energy_o  = energy_s3;
  assign quartic_o = quartic_s3;
  assign full_o    = full_s3;

endmodule
