// Soft-path outputs
module rb_hdr_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire        ot_live_i,
    input  wire        ot_write_i,
    input  wire        ot_ticket_i,
    input  wire        ot_abort_i,
    input  wire        ot_info_i,
    input  wire [ 4:0] ot_ch_i,
    input  wire [ 1:0] ot_epoch_i,
    input  wire [ 8:0] ot_wptr_i,
    input  wire [31:0] ot_word_i,
    input  wire        ot_final_i,
    input  wire [ 3:0] ot_tag_i,
    input  wire        ot_lock_i,
    input  wire [63:0] ot_time_i,
    input  wire [15:0] ot_freq_i,
    input  wire [15:0] ot_bseq_i,
    input  wire [15:0] ot_snr_i,
    input  wire        ot_spare_i,
    input  wire [ 1:0] ot_rate_i,
    input  wire [ 2:0] ot_count_i,
    output wire        ot_wr_valid_o,
    output wire [ 4:0] ot_ch_o,
    output wire [ 7:0] ot_wr_addr_o,
    output wire [31:0] ot_wr_data_o,
    output wire [ 3:0] ot_tag_o,
    output wire        ot_ab_valid_o,
    output wire [10:0] ot_ab_resume_o,
    output wire        ot_bi_valid_o,
    output wire [63:0] ot_bi_time_o,
    output wire [15:0] ot_bi_freq_o,
    output wire [15:0] ot_bi_snr_o,
    output wire        ot_bi_lock_o,
    output wire        ot_bi_spare_o,
    output wire [ 1:0] ot_bi_rate_o,
    output wire [ 2:0] ot_bi_count_o,
    output wire [15:0] ot_bi_bseq_o,
    output wire        ot_tk_valid_o,
    output wire [ 4:0] ot_tk_ch_o,
    output wire [ 3:0] ot_tk_tag_o,
    output wire        ot_tk_final_o
);

  `include "rb_defs.vh"

  // stage h3: soft-buffer writes, aborts and burst information

  reg                      wr_valid_h3;
  reg [      RB_LCH_W-1:0] wr_ch_h3;
  reg [RB_BUF_WADDR_W-1:0] wr_addr_h3;
  reg [ RB_BUF_WORD_W-1:0] wr_data_h3;
  reg                      ticket_h3;
  reg                      final_h3;
  reg [    RB_EPOCH_W-1:0] epoch_h3;
  reg [      RB_TAG_W-1:0] tag_h3;
  reg                      ab_valid_h3;
  reg [  RB_BUF_PTR_W-1:0] ab_resume_h3;
  reg                      bi_valid_h3;
  reg                      bi_lock_h3;
  reg [     RB_TIME_W-1:0] bi_time_h3;
  reg [     RB_FREQ_W-1:0] bi_freq_h3;
  reg [     RB_BSEQ_W-1:0] bi_bseq_h3;
  reg [      RB_SNR_W-1:0] bi_snr_h3;
  reg                      bi_spare_h3;
  reg [               1:0] bi_rate_h3;
  reg [  RB_MSG_IDX_W-1:0] bi_count_h3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_h3 <= 1'b0;
      ticket_h3   <= 1'b0;
      ab_valid_h3 <= 1'b0;
      bi_valid_h3 <= 1'b0;
    end else begin
      wr_valid_h3 <= ot_write_i && ot_live_i;
      ticket_h3   <= ot_ticket_i && ot_live_i;
      ab_valid_h3 <= ot_abort_i && ot_live_i;
      bi_valid_h3 <= ot_info_i && ot_live_i;
    end
  end

  always @(posedge clk) begin
    wr_ch_h3     <= ot_ch_i;
    wr_addr_h3   <= ot_wptr_i[RB_BUF_WADDR_W-1:0];
    wr_data_h3   <= ot_word_i;
    final_h3     <= ot_final_i;
    epoch_h3     <= ot_epoch_i;
    tag_h3       <= ot_tag_i;
    ab_resume_h3 <= {ot_wptr_i, 2'b00};
    bi_lock_h3   <= ot_lock_i;
    bi_time_h3   <= ot_time_i;
    bi_freq_h3   <= ot_freq_i;
    bi_bseq_h3   <= ot_bseq_i;
    bi_snr_h3    <= ot_snr_i;
    bi_spare_h3  <= ot_spare_i;
    bi_rate_h3   <= ot_rate_i;
    bi_count_h3  <= ot_count_i;
  end

  // post a ticket in the clock after its word
  reg                tk_valid_h4;
  reg [RB_LCH_W-1:0] tk_ch_h4;
  reg [RB_TAG_W-1:0] tk_tag_h4;
  reg                tk_final_h4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_valid_h4 <= 1'b0;
    end else begin
      tk_valid_h4 <= ticket_h3 && rg_ch_enable_i[wr_ch_h3] &&
          (rg_ch_epoch_i[wr_ch_h3*RB_EPOCH_W+:RB_EPOCH_W] == epoch_h3);
    end
  end

  always @(posedge clk) begin
    tk_ch_h4    <= wr_ch_h3;
    tk_tag_h4   <= tag_h3;
    tk_final_h4 <= final_h3;
  end

  assign ot_wr_valid_o  = wr_valid_h3;
  assign ot_ch_o        = wr_ch_h3;
  assign ot_wr_addr_o   = wr_addr_h3;
  assign ot_wr_data_o   = wr_data_h3;
  assign ot_tag_o       = tag_h3;
  assign ot_ab_valid_o  = ab_valid_h3;
  assign ot_ab_resume_o = ab_resume_h3;
  assign ot_bi_valid_o  = bi_valid_h3;
  assign ot_bi_time_o   = bi_time_h3;
  assign ot_bi_freq_o   = bi_freq_h3;
  assign ot_bi_snr_o    = bi_snr_h3;
  assign ot_bi_lock_o   = bi_lock_h3;
  assign ot_bi_spare_o  = bi_spare_h3;
  assign ot_bi_rate_o   = bi_rate_h3;
  assign ot_bi_count_o  = bi_count_h3;
  assign ot_bi_bseq_o   = bi_bseq_h3;
  assign ot_tk_valid_o  = tk_valid_h4;
  assign ot_tk_ch_o     = tk_ch_h4;
  assign ot_tk_tag_o    = tk_tag_h4;
  assign ot_tk_final_o  = tk_final_h4;

endmodule
