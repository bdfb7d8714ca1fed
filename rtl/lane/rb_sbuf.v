// Soft buffers
module rb_sbuf (
    input wire clk,
    input wire rst_n,
    input wire sp_wr_valid_i,
    input wire [4:0] sp_wr_ch_i,
    input wire [7:0] sp_wr_addr_i,
    input wire [31:0] sp_wr_data_i,
    input wire sp_tk_valid_i,
    input wire [4:0] sp_tk_ch_i,
    input wire [3:0] sp_tk_tag_i,
    input wire sp_tk_final_i,
    input wire dc_rd_req_i,
    input wire [4:0] dc_rd_ch_i,
    input wire [7:0] dc_rd_addr_i,
    output wire sb_rd_gnt_o,
    output wire sb_rd_valid_o,
    output wire [31:0] sb_rd_data_o,
    output wire sb_tk_valid_o,
    output wire [4:0] sb_tk_ch_o,
    output wire [3:0] sb_tk_tag_o,
    output wire sb_tk_final_o
);

  `include "rb_defs.vh"

  localparam QUEUE_DEPTH = 2;
  localparam RAM_DEPTH = RB_LANE_CH * (RB_BUF_STEPS / RB_BUF_WORD_STEPS);
  localparam RAM_ADDR_W = RB_LCH_W + RB_BUF_WADDR_W;

  // queue entry fields, LSB first
  localparam TK_FINAL_LSB = 0;
  localparam TK_TAG_LSB = TK_FINAL_LSB + 1;
  localparam TK_CH_LSB = TK_TAG_LSB + RB_TAG_W;
  localparam TK_VALID_LSB = TK_CH_LSB + RB_LCH_W;
  localparam WR_DATA_LSB = TK_VALID_LSB + 1;
  localparam WR_ADDR_LSB = WR_DATA_LSB + RB_BUF_WORD_W;
  localparam WR_CH_LSB = WR_ADDR_LSB + RB_BUF_WADDR_W;
  localparam WR_VALID_LSB = WR_CH_LSB + RB_LCH_W;
  localparam ENTRY_W = WR_VALID_LSB + 1;

  wire [ENTRY_W-1:0] push_entry;
  wire [ENTRY_W-1:0] head_entry;
  wire head_valid;

  wire head_write;
  wire head_ticket;
  wire rd_grant;
  wire ram_en;
  wire [RAM_ADDR_W-1:0] ram_addr;
  wire [RB_BUF_WORD_W-1:0] ram_rdata;

  reg rd_pending_q;
  reg rd_valid_q;
  reg [RB_BUF_WORD_W-1:0] rd_data_q;
  reg tk_valid_q;
  reg [RB_LCH_W-1:0] tk_ch_q;
  reg [RB_TAG_W-1:0] tk_tag_q;
  reg tk_final_q;

  // a write and a ticket of the same clock share one entry, write first
  assign push_entry = {
    sp_wr_valid_i,
    sp_wr_ch_i,
    sp_wr_addr_i,
    sp_wr_data_i,
    sp_tk_valid_i,
    sp_tk_ch_i,
    sp_tk_tag_i,
    sp_tk_final_i
  };

  rb_sbuf_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (sp_wr_valid_i || sp_tk_valid_i),
      .push_data_i (push_entry),
      .pop_i       (head_valid),
      .head_valid_o(head_valid),
      .head_data_o (head_entry)
  );

  // writes own the RAM whenever one waits
  assign head_write = head_valid && head_entry[WR_VALID_LSB];
  assign head_ticket = head_valid && head_entry[TK_VALID_LSB];
  assign rd_grant = dc_rd_req_i && !head_write;
  assign ram_en = head_write || dc_rd_req_i;
  assign ram_addr = head_write ?
      {head_entry[WR_CH_LSB+:RB_LCH_W], head_entry[WR_ADDR_LSB+:RB_BUF_WADDR_W]} :
      {dc_rd_ch_i, dc_rd_addr_i};

  rb_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RB_BUF_WORD_W)
  ) u_ram (
      .clk        (clk),
      .ram_en_i   (ram_en),
      .ram_we_i   (head_write),
      .ram_addr_i (ram_addr),
      .ram_wdata_i(head_entry[WR_DATA_LSB+:RB_BUF_WORD_W]),
      .ram_rdata_o(ram_rdata)
  );

  // return read data two clocks after the grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= 1'b0;
      rd_valid_q   <= 1'b0;
    end else begin
      rd_pending_q <= rd_grant;
      rd_valid_q   <= rd_pending_q;
    end
  end

  always @(posedge clk) begin
    if (rd_pending_q) begin
      rd_data_q <= ram_rdata;
    end
  end

  // release a ticket in the clock after the writes ahead of it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_valid_q <= 1'b0;
      tk_ch_q    <= {RB_LCH_W{1'b0}};
      tk_tag_q   <= {RB_TAG_W{1'b0}};
      tk_final_q <= 1'b0;
    end else begin
      tk_valid_q <= head_ticket;
      if (head_ticket) begin
        tk_ch_q    <= head_entry[TK_CH_LSB+:RB_LCH_W];
        tk_tag_q   <= head_entry[TK_TAG_LSB+:RB_TAG_W];
        tk_final_q <= head_entry[TK_FINAL_LSB];
      end
    end
  end

  assign sb_rd_gnt_o   = rd_grant;
  assign sb_rd_valid_o = rd_valid_q;
  assign sb_rd_data_o  = rd_data_q;
  assign sb_tk_valid_o = tk_valid_q;
  assign sb_tk_ch_o    = tk_ch_q;
  assign sb_tk_tag_o   = tk_tag_q;
  assign sb_tk_final_o = tk_final_q;

endmodule
