// Lane ingest
module rb_ing #(
    parameter LANE = 0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire s_axis_tvalid,
    output wire s_axis_tready,
    input  wire [31:0] s_axis_tdata,
    input  wire [7:0] s_axis_tuser,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [31:0] rg_agc_i,
    output wire ig_valid_o,
    output wire [4:0] ig_ch_o,
    output wire [1:0] ig_epoch_o,
    output wire [11:0] ig_i_o,
    output wire [11:0] ig_q_o,
    output wire ig_lane_err_o
);

  // placeholder until the unit is written
  assign s_axis_tready = 0;
  assign ig_valid_o = 0;
  assign ig_ch_o = 0;
  assign ig_epoch_o = 0;
  assign ig_i_o = 0;
  assign ig_q_o = 0;
  assign ig_lane_err_o = 0;

endmodule
