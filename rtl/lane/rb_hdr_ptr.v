// Soft-buffer pointers and burst flags
module rb_hdr_ptr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire        dc_free_valid_i,
    input  wire [ 4:0] dc_free_ch_i,
    input  wire [10:0] dc_free_ptr_i,
    input  wire        pt_visit_i,
    input  wire [ 4:0] pt_visit_ch_i,
    input  wire        pt_commit_i,
    input  wire [ 4:0] pt_ch_i,
    input  wire        pt_open_i,
    input  wire        pt_close_i,
    input  wire        pt_word_i,
    input  wire        pt_launch_i,
    input  wire        pt_result_i,
    input  wire [ 4:0] pt_result_ch_i,
    input  wire        pt_result_ok_i,
    input  wire        pt_result_done_i,
    output wire        pt_first_o,
    output wire [ 8:0] pt_wptr_o,
    output wire [10:0] pt_free_o,
    output wire [ 3:0] pt_result_tag_o,
    output wire [ 8:0] pt_result_wptr_o,
    output wire        pt_result_wait_o,
    output wire [31:0] pt_busy_o
);

  `include "rb_defs.vh"

  localparam WORD_PTR_W = RB_BUF_PTR_W - 2;
  localparam [RB_BUF_PTR_W-1:0] BUF_LIMIT = RB_BUF_STEPS;
  localparam [RB_BUF_PTR_W-1:0] WORD_STEPS = RB_BUF_WORD_STEPS;

  genvar c;

  // per-channel pointers and flags

  reg [RB_LANE_CH-1:0] first_q;
  reg [RB_LANE_CH-1:0] busy_q;
  reg [WORD_PTR_W-1:0] wptr_q[0:RB_LANE_CH-1];
  reg [RB_BUF_PTR_W-1:0] free_q[0:RB_LANE_CH-1];
  reg [RB_TAG_W-1:0] tags_q[0:RB_LANE_CH-1];
  reg [RB_LANE_CH-1:0] res_wait_q;

  wire word_commit_h1 = pt_word_i;

  // A free pointer ahead of the write pointer can only be left over from the
  // channel's previous enable, so it is ignored.
  wire [RB_BUF_PTR_W-1:0] free_gap = {wptr_q[dc_free_ch_i], 2'b00} - dc_free_ptr_i;
  wire free_take = dc_free_valid_i && (free_gap <= BUF_LIMIT);

  generate
    for (c = 0; c < RB_LANE_CH; c = c + 1) begin : g_channel
      wire here_h1 = pt_commit_i && (pt_ch_i == c);
      wire here_result = pt_result_i && (pt_result_ch_i == c);

      // Enabling the channel restarts its pointers and burst tags at zero.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_q[c] <= 1'b0;
          busy_q[c] <= 1'b0;
          wptr_q[c] <= {WORD_PTR_W{1'b0}};
          free_q[c] <= {RB_BUF_PTR_W{1'b0}};
          tags_q[c] <= {RB_TAG_W{1'b0}};
          res_wait_q[c] <= 1'b0;
        end else if (rg_ch_start_i[c]) begin
          first_q[c] <= 1'b1;
          busy_q[c] <= 1'b0;
          wptr_q[c] <= {WORD_PTR_W{1'b0}};
          free_q[c] <= {RB_BUF_PTR_W{1'b0}};
          tags_q[c] <= {RB_TAG_W{1'b0}};
          res_wait_q[c] <= 1'b0;
        end else begin
          if (pt_visit_i && (pt_visit_ch_i == c)) begin
            first_q[c] <= 1'b0;
          end
          if (here_h1 && pt_open_i) begin
            busy_q[c] <= 1'b1;
          end else if ((here_h1 && pt_close_i) || (here_result && !pt_result_ok_i)) begin
            busy_q[c] <= 1'b0;
          end
          if (here_h1 && word_commit_h1) begin
            wptr_q[c] <= wptr_q[c] + 1'b1;
          end
          if (free_take && (dc_free_ch_i == c)) begin
            free_q[c] <= dc_free_ptr_i;
          end
          if (here_result && pt_result_ok_i) begin
            tags_q[c] <= tags_q[c] + 1'b1;
          end
          if (here_h1 && pt_launch_i) begin
            res_wait_q[c] <= 1'b1;
          end else if (pt_result_done_i && (pt_result_ch_i == c)) begin
            res_wait_q[c] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // busy: a burst in the unit or unfreed steps in the soft buffer

  reg [RB_LANE_CH-1:0] busy_out_q;

  generate
    for (c = 0; c < RB_LANE_CH; c = c + 1) begin : g_busy
      wire [RB_BUF_PTR_W-1:0] unfreed = {wptr_q[c], 2'b00} - free_q[c];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_out_q[c] <= 1'b0;
        end else begin
          busy_out_q[c] <= rg_ch_enable_i[c] && !rg_ch_start_i[c] &&
              (busy_q[c] || (unfreed >= WORD_STEPS));
        end
      end
    end
  endgenerate

  assign pt_first_o       = first_q[pt_visit_ch_i];
  assign pt_wptr_o        = wptr_q[pt_ch_i];
  assign pt_free_o        = free_q[pt_ch_i];
  assign pt_result_tag_o  = tags_q[pt_result_ch_i];
  assign pt_result_wptr_o = wptr_q[pt_result_ch_i];
  assign pt_result_wait_o = res_wait_q[pt_result_ch_i];
  assign pt_busy_o        = busy_out_q;

endmodule
