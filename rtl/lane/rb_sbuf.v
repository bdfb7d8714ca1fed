// Soft buffers
module rb_sbuf (
    input  wire clk,
    input  wire rst_n,
    input  wire sp_wr_valid_i,
    input  wire [4:0] sp_wr_ch_i,
    input  wire [7:0] sp_wr_addr_i,
    input  wire [31:0] sp_wr_data_i,
    input  wire sp_tk_valid_i,
    input  wire [4:0] sp_tk_ch_i,
    input  wire [3:0] sp_tk_tag_i,
    input  wire sp_tk_final_i,
    input  wire dc_rd_req_i,
    input  wire [4:0] dc_rd_ch_i,
    input  wire [7:0] dc_rd_addr_i,
    output wire sb_rd_gnt_o,
    output wire sb_rd_valid_o,
    output wire [31:0] sb_rd_data_o,
    output wire sb_tk_valid_o,
    output wire [4:0] sb_tk_ch_o,
    output wire [3:0] sb_tk_tag_o,
    output wire sb_tk_final_o
);

  // placeholder until the unit is written
  assign sb_rd_gnt_o = 0;
  assign sb_rd_valid_o = 0;
  assign sb_rd_data_o = 0;
  assign sb_tk_valid_o = 0;
  assign sb_tk_ch_o = 0;
  assign sb_tk_tag_o = 0;
  assign sb_tk_final_o = 0;

endmodule
