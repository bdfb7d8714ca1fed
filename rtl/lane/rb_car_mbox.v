// Carrier seed mailbox
module rb_car_mbox (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire        dt_cs_valid_i,
    input  wire [ 4:0] dt_cs_ch_i,
    input  wire [ 1:0] dt_cs_epoch_i,
    input  wire [15:0] dt_cs_hdr_sym_i,
    input  wire        dt_cs_half_i,
    input  wire        dt_cs_tseq_i,
    input  wire [15:0] dt_cs_freq_i,
    input  wire [15:0] dt_cs_phase_i,
    input  wire        mb_live_i,
    input  wire        mb_mid_i,
    input  wire [ 4:0] mb_ch_i,
    input  wire [ 1:0] mb_epoch_i,
    input  wire [15:0] mb_sym_i,
    output wire        mb_post_o,
    output wire        mb_first_o,
    output wire        mb_seed_o,
    output wire        mb_half_o,
    output wire        mb_tseq_o,
    output wire [15:0] mb_freq_o,
    output wire [15:0] mb_phase_o
);

  `include "rb_defs.vh"

  genvar c;

  // first visit and seed mailbox

  reg [RB_LANE_CH-1:0] first_q;
  reg [RB_LANE_CH-1:0] mb_pend_q;
  reg [RB_LANE_CH-1:0] mb_half_q;
  reg [RB_LANE_CH-1:0] mb_tseq_q;
  reg [RB_EPOCH_W-1:0] mb_epoch_q[0:RB_LANE_CH-1];
  reg [RB_SYM_W-1:0] mb_sym_q[0:RB_LANE_CH-1];
  reg [RB_FREQ_W-1:0] mb_freq_q[0:RB_LANE_CH-1];
  reg [RB_PHASE_W-1:0] mb_phase_q[0:RB_LANE_CH-1];

  wire                  mb_post = dt_cs_valid_i && rg_ch_enable_i[dt_cs_ch_i] &&
      (rg_ch_epoch_i[dt_cs_ch_i*RB_EPOCH_W+:RB_EPOCH_W] == dt_cs_epoch_i);

  // compare the delayed symbol with the seed
  wire [RB_SYM_W-1:0] seed_gap_c0 = mb_sym_i - mb_sym_q[mb_ch_i];
  wire seed_stale_c0 = mb_epoch_q[mb_ch_i] != mb_epoch_i;
  wire                  mb_take = mb_live_i && mb_mid_i && mb_pend_q[mb_ch_i] &&
      (seed_stale_c0 || !seed_gap_c0[RB_SYM_W-1]);
  wire seed_c0 = mb_take && !seed_stale_c0 && (seed_gap_c0 == {RB_SYM_W{1'b0}});

  // A post in the clock of a take is kept for the next visit. A post in the
  // clock of a channel start belongs to the channel's previous life and is dropped.
  generate
    for (c = 0; c < RB_LANE_CH; c = c + 1) begin : g_mailbox
      wire post_here = mb_post && (dt_cs_ch_i == c);
      wire take_here = mb_take && (mb_ch_i == c);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mb_pend_q[c] <= 1'b0;
          first_q[c]   <= 1'b0;
        end else begin
          if (rg_ch_start_i[c]) begin
            mb_pend_q[c] <= 1'b0;
          end else if (post_here) begin
            mb_pend_q[c] <= 1'b1;
          end else if (take_here) begin
            mb_pend_q[c] <= 1'b0;
          end
          if (rg_ch_start_i[c]) begin
            first_q[c] <= 1'b1;
          end else if (mb_live_i && (mb_ch_i == c)) begin
            first_q[c] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // store the seed fields
  always @(posedge clk) begin
    if (mb_post) begin
      mb_half_q[dt_cs_ch_i]  <= dt_cs_half_i;
      mb_tseq_q[dt_cs_ch_i]  <= dt_cs_tseq_i;
      mb_epoch_q[dt_cs_ch_i] <= dt_cs_epoch_i;
      mb_sym_q[dt_cs_ch_i]   <= dt_cs_hdr_sym_i;
      mb_freq_q[dt_cs_ch_i]  <= dt_cs_freq_i;
      mb_phase_q[dt_cs_ch_i] <= dt_cs_phase_i;
    end
  end

  // give the channel's flag and seed in c1
  reg                  first_c1;
  reg                  seed_c1;
  reg                  seed_half_c1;
  reg                  seed_tseq_c1;
  reg [ RB_FREQ_W-1:0] seed_freq_c1;
  reg [RB_PHASE_W-1:0] seed_phase_c1;

  always @(posedge clk) begin
    first_c1      <= first_q[mb_ch_i];
    seed_c1       <= seed_c0;
    seed_half_c1  <= mb_half_q[mb_ch_i];
    seed_tseq_c1  <= mb_tseq_q[mb_ch_i];
    seed_freq_c1  <= mb_freq_q[mb_ch_i];
    seed_phase_c1 <= mb_phase_q[mb_ch_i];
  end

  assign mb_post_o  = mb_post;
  assign mb_first_o = first_c1;
  assign mb_seed_o  = seed_c1;
  assign mb_half_o  = seed_half_c1;
  assign mb_tseq_o  = seed_tseq_c1;
  assign mb_freq_o  = seed_freq_c1;
  assign mb_phase_o = seed_phase_c1;

endmodule
