// Burst information store
module rb_par_info (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] ch_start_i,
    // posts from the two lanes, channel numbers local to the lane
    input  wire [  1:0] bi_valid_i,
    input  wire [  9:0] bi_ch_i,
    input  wire [  7:0] bi_tag_i,
    input  wire [127:0] bi_time_i,
    input  wire [ 31:0] bi_freq_i,
    input  wire [ 31:0] bi_snr_i,
    input  wire [  1:0] bi_lock_i,
    input  wire [  1:0] bi_spare_i,
    input  wire [  3:0] bi_rate_i,
    input  wire [  5:0] bi_count_i,
    input  wire [ 31:0] bi_bseq_i,
    // lookup by global channel and tag, answered two clocks later
    input  wire         look_valid_i,
    input  wire [  5:0] look_ch_i,
    input  wire [  3:0] look_tag_i,
    output wire         info_found_o,
    output wire [ 63:0] info_time_o,
    output wire [ 15:0] info_freq_o,
    output wire [ 15:0] info_snr_o,
    output wire         info_lock_o,
    output wire         info_spare_o,
    output wire [  1:0] info_rate_o,
    output wire [  2:0] info_count_o,
    output wire [ 15:0] info_bseq_o
);

  `include "rb_defs.vh"

  localparam LANES = 2;
  localparam SLOTS = 2;
  localparam ADDR_W = RB_LCH_W + 1;
  localparam COUNT_W = 3;
  localparam RATE_W = 2;

  // stored word
  localparam TIME_LSB = 0;
  localparam FREQ_LSB = TIME_LSB + RB_TIME_W;
  localparam SNR_LSB = FREQ_LSB + RB_FREQ_W;
  localparam BSEQ_LSB = SNR_LSB + RB_SNR_W;
  localparam RATE_LSB = BSEQ_LSB + RB_BSEQ_W;
  localparam COUNT_LSB = RATE_LSB + RATE_W;
  localparam LOCK_BIT = COUNT_LSB + COUNT_W;
  localparam SPARE_BIT = LOCK_BIT + 1;
  localparam INFO_W = SPARE_BIT + 1;

  // slot tags and validity per channel
  reg  [RB_NUM_CH-1:0] valid0_q;
  reg  [RB_NUM_CH-1:0] valid1_q;
  reg  [RB_NUM_CH-1:0] next_slot_q;
  reg  [ RB_TAG_W-1:0] tag0_q                                [0:RB_NUM_CH-1];
  reg  [ RB_TAG_W-1:0] tag1_q                                [0:RB_NUM_CH-1];

  // Each post takes the older slot. A channel start empties both slots first,
  // so a post in the same clock lands in slot 0.
  wire [RB_NUM_CH-1:0] post_hit;
  wire [RB_NUM_CH-1:0] post_slot = next_slot_q & ~ch_start_i;
  wire [   ADDR_W-1:0] post_addr                             [    0:LANES-1];
  wire [   INFO_W-1:0] post_word                             [    0:LANES-1];

  genvar l;
  genvar i;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_post
      wire [RB_LCH_W-1:0] local_ch = bi_ch_i[l*RB_LCH_W+:RB_LCH_W];

      assign post_addr[l] = {local_ch, post_slot[l*RB_LANE_CH+local_ch]};
      assign post_word[l] = {
        bi_spare_i[l],
        bi_lock_i[l],
        bi_count_i[l*COUNT_W+:COUNT_W],
        bi_rate_i[l*RATE_W+:RATE_W],
        bi_bseq_i[l*RB_BSEQ_W+:RB_BSEQ_W],
        bi_snr_i[l*RB_SNR_W+:RB_SNR_W],
        bi_freq_i[l*RB_FREQ_W+:RB_FREQ_W],
        bi_time_i[l*RB_TIME_W+:RB_TIME_W]
      };

      for (i = 0; i < RB_LANE_CH; i = i + 1) begin : g_ch
        localparam CH = l * RB_LANE_CH + i;

        assign post_hit[CH] = bi_valid_i[l] && local_ch == i;

        // record the tag of the slot taken
        always @(posedge clk) begin
          if (post_hit[CH] && !post_slot[CH]) begin
            tag0_q[CH] <= bi_tag_i[l*RB_TAG_W+:RB_TAG_W];
          end
          if (post_hit[CH] && post_slot[CH]) begin
            tag1_q[CH] <= bi_tag_i[l*RB_TAG_W+:RB_TAG_W];
          end
        end
      end
    end
  endgenerate

  // update slot state
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid0_q    <= {RB_NUM_CH{1'b0}};
      valid1_q    <= {RB_NUM_CH{1'b0}};
      next_slot_q <= {RB_NUM_CH{1'b0}};
    end else begin
      for (c = 0; c < RB_NUM_CH; c = c + 1) begin
        if (ch_start_i[c]) begin
          valid0_q[c]    <= 1'b0;
          valid1_q[c]    <= 1'b0;
          next_slot_q[c] <= 1'b0;
        end
        if (post_hit[c] && !post_slot[c]) begin
          valid0_q[c]    <= 1'b1;
          next_slot_q[c] <= 1'b1;
        end
        if (post_hit[c] && post_slot[c]) begin
          valid1_q[c]    <= 1'b1;
          next_slot_q[c] <= 1'b0;
        end
      end
    end
  end

  // match the tag against both slots, the newer one winning a tie
  wire match0 = valid0_q[look_ch_i] && tag0_q[look_ch_i] == look_tag_i;
  wire match1 = valid1_q[look_ch_i] && tag1_q[look_ch_i] == look_tag_i;
  wire look_slot = match1 && (!match0 || next_slot_q[look_ch_i] == 1'b0);
  wire [ADDR_W-1:0] look_addr = {look_ch_i[RB_LCH_W-1:0], look_slot};
  wire look_lane = look_ch_i[RB_CH_W-1];

  // one store per lane, so both lanes can post in one clock
  wire [INFO_W-1:0] lane_word[0:LANES-1];

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_store
      rb_ram_1r1w #(
          .DEPTH(RB_LANE_CH * SLOTS),
          .WIDTH(INFO_W)
      ) u_store (
          .clk        (clk),
          .ram_re_i   (look_valid_i && look_lane == l),
          .ram_raddr_i(look_addr),
          .ram_rdata_o(lane_word[l]),
          .ram_we_i   (bi_valid_i[l]),
          .ram_waddr_i(post_addr[l]),
          .ram_wdata_i(post_word[l])
      );
    end
  endgenerate

  // read stage
  reg read_valid_q;
  reg read_found_q;
  reg read_lane_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_found_q <= 1'b0;
      read_lane_q  <= 1'b0;
    end else begin
      read_valid_q <= look_valid_i;
      if (look_valid_i) begin
        read_found_q <= match0 || match1;
        read_lane_q  <= look_lane;
      end
    end
  end

  // Hold the answer until the next lookup. A miss reads as zero, so no RAM
  // contents of an unwritten slot leave the unit.
  reg              info_found_q;
  reg [INFO_W-1:0] info_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_found_q <= 1'b0;
      info_q       <= {INFO_W{1'b0}};
    end else if (read_valid_q) begin
      info_found_q <= read_found_q;
      info_q       <= read_found_q ? lane_word[read_lane_q] : {INFO_W{1'b0}};
    end
  end

  assign info_found_o = info_found_q;
  assign info_time_o  = info_q[TIME_LSB+:RB_TIME_W];
  assign info_freq_o  = info_q[FREQ_LSB+:RB_FREQ_W];
  assign info_snr_o   = info_q[SNR_LSB+:RB_SNR_W];
  assign info_bseq_o  = info_q[BSEQ_LSB+:RB_BSEQ_W];
  assign info_rate_o  = info_q[RATE_LSB+:RATE_W];
  assign info_count_o = info_q[COUNT_LSB+:COUNT_W];
  assign info_lock_o  = info_q[LOCK_BIT];
  assign info_spare_o = info_q[SPARE_BIT];

endmodule
