// Carrier delay line
module rb_car_line #(
    parameter DELAY = 12
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ln_valid_i,
    input  wire        ln_live_i,
    input  wire [ 4:0] ln_ch_i,
    input  wire        ln_phase_i,
    input  wire [15:0] ln_sym_i,
    input  wire        ln_tseq_i,
    input  wire [11:0] ln_i_i,
    input  wire [11:0] ln_q_i,
    input  wire        ln_first_i,
    input  wire        ln_seed_i,
    input  wire        ln_seed_half_i,
    input  wire        ln_seed_tseq_i,
    output wire [15:0] ln_line_sym_o,
    output wire [ 4:0] ln_ch_o,
    output wire        ln_run_o,
    output wire        ln_start_o,
    output wire [12:0] ln_pos_o,
    output wire        ln_seeded_o,
    output wire        ln_clean_o,
    output wire [11:0] ln_i_o,
    output wire [11:0] ln_q_o
);

  `include "rb_defs.vh"
  `include "rb_tim_coef.vh"

  // line layout
  localparam LINE_ADDR_W = 4;
  localparam LINE_DEPTH = RB_LANE_CH << LINE_ADDR_W;
  localparam PAIR_W = 1 + 4 * RB_MF_W;
  localparam FILL_W = 4;
  localparam [FILL_W-1:0] FILL_MAX = {FILL_W{1'b1}};
  localparam [RB_POS_W-1:0] POS_MAX = {RB_POS_W{1'b1}};

  // The matched filter reaches eight pairs back, so a pair's output holds
  // interpolants of one timing phase only after nine pairs of one tseq.
  localparam STREAK_W = 4;
  localparam CLEAN_PAIRS = RB_MF_HALF / 2 + 1;
  localparam [STREAK_W-1:0] STREAK_CLEAN = CLEAN_PAIRS[STREAK_W-1:0];

  localparam SEQ_W = 2 * RB_MF_W + FILL_W + 1 + RB_POS_W + 2 + STREAK_W + 1;

  // pair of the delayed symbol
  wire [            RB_SYM_W-1:0] line_sym_c0 = ln_sym_i - DELAY[RB_SYM_W-1:0];

  // sequence state and line RAMs

  wire                            seq_we;
  wire [               SEQ_W-1:0] seq_wdata;
  wire [               SEQ_W-1:0] seq_rdata;
  wire                            line_we;
  wire [LINE_ADDR_W+RB_LCH_W-1:0] line_waddr;
  wire [              PAIR_W-1:0] line_wdata;
  wire [              PAIR_W-1:0] line_rdata;
  reg  [            RB_LCH_W-1:0] ch_c1;

  // sequence state, written in c1
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(SEQ_W),
      .MACRO(1)
  ) u_seq_ram (
      .clk        (clk),
      .ram_re_i   (ln_valid_i),
      .ram_raddr_i(ln_ch_i),
      .ram_rdata_o(seq_rdata),
      .ram_we_i   (seq_we),
      .ram_waddr_i(ch_c1),
      .ram_wdata_i(seq_wdata)
  );

  // symbol pairs, sixteen per channel
  rb_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(PAIR_W)
  ) u_line_ram (
      .clk        (clk),
      .ram_re_i   (ln_valid_i && ln_phase_i),
      .ram_raddr_i({ln_ch_i, line_sym_c0[LINE_ADDR_W-1:0]}),
      .ram_rdata_o(line_rdata),
      .ram_we_i   (line_we),
      .ram_waddr_i(line_waddr),
      .ram_wdata_i(line_wdata)
  );

  // stage c1: sequence, seed start and sample choice

  reg                   valid_c1;
  reg                   phase_c1;
  reg [LINE_ADDR_W-1:0] sym_c1;
  reg                   tseq_c1;
  reg [    RB_MF_W-1:0] i_c1;
  reg [    RB_MF_W-1:0] q_c1;

  // carry the item
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
    end else begin
      valid_c1 <= ln_live_i;
    end
  end

  always @(posedge clk) begin
    ch_c1    <= ln_ch_i;
    phase_c1 <= ln_phase_i;
    sym_c1   <= ln_sym_i[LINE_ADDR_W-1:0];
    tseq_c1  <= ln_tseq_i;
    i_c1     <= ln_i_i;
    q_c1     <= ln_q_i;
  end

  wire [ RB_MF_W-1:0] hold_i_c1;
  wire [ RB_MF_W-1:0] hold_q_c1;
  wire [  FILL_W-1:0] fill_c1;
  wire                active_c1;
  wire [RB_POS_W-1:0] pos_c1;
  wire                burst_tseq_c1;
  wire                burst_half_c1;
  wire [STREAK_W-1:0] streak_c1;
  wire                streak_tseq_c1;

  // use initial values on the first visit
  assign {
    hold_i_c1,
    hold_q_c1,
    fill_c1,
    active_c1,
    pos_c1,
    burst_tseq_c1,
    burst_half_c1,
    streak_c1,
    streak_tseq_c1
  } = ln_first_i ? {SEQ_W{1'b0}} : seq_rdata;

  wire pair_c1 = valid_c1 && phase_c1;
  wire start_c1 = pair_c1 && ln_seed_i && (fill_c1 >= DELAY[FILL_W-1:0]);
  wire run_c1 = pair_c1 && (active_c1 || start_c1);

  // advance the burst
  wire [RB_POS_W-1:0] next_pos_c1 = start_c1 ? {RB_POS_W{1'b0}} :
      (run_c1 && (pos_c1 != POS_MAX)) ? pos_c1 + 1'b1 : pos_c1;
  wire next_tseq_c1 = start_c1 ? ln_seed_tseq_i : burst_tseq_c1;
  wire next_half_c1 = start_c1 ? ln_seed_half_i : burst_half_c1;
  wire [FILL_W-1:0] next_fill_c1 = (pair_c1 && (fill_c1 != FILL_MAX)) ? fill_c1 + 1'b1 : fill_c1;
  wire [RB_MF_W-1:0] next_hold_i_c1 = phase_c1 ? hold_i_c1 : i_c1;
  wire [RB_MF_W-1:0] next_hold_q_c1 = phase_c1 ? hold_q_c1 : q_c1;

  wire [STREAK_W-1:0] next_streak_c1;
  wire next_streak_tseq_c1;

  assign seq_we = valid_c1;
  assign seq_wdata = {
    next_hold_i_c1,
    next_hold_q_c1,
    next_fill_c1,
    active_c1 || start_c1,
    next_pos_c1,
    next_tseq_c1,
    next_half_c1,
    next_streak_c1,
    next_streak_tseq_c1
  };

  // write the completed pair
  assign line_we = pair_c1;
  assign line_waddr = {ch_c1, sym_c1};
  assign line_wdata = {tseq_c1, hold_i_c1, hold_q_c1, i_c1, q_c1};

  wire               line_tseq_c1;
  wire [RB_MF_W-1:0] line_on_i_c1;
  wire [RB_MF_W-1:0] line_on_q_c1;
  wire [RB_MF_W-1:0] line_mid_i_c1;
  wire [RB_MF_W-1:0] line_mid_q_c1;

  assign {line_tseq_c1, line_on_i_c1, line_on_q_c1, line_mid_i_c1, line_mid_q_c1} = line_rdata;

  // count the pairs of one tseq leaving the line
  wire line_ok_c1 = fill_c1 >= DELAY[FILL_W-1:0];
  wire streak_same_c1 = (streak_c1 != {STREAK_W{1'b0}}) && (line_tseq_c1 == streak_tseq_c1);
  assign next_streak_c1 = !pair_c1 ? streak_c1 : !line_ok_c1 ? {STREAK_W{1'b0}} :
      !streak_same_c1 ? {{(STREAK_W - 1) {1'b0}}, 1'b1} :
      (streak_c1 == STREAK_CLEAN) ? streak_c1 : streak_c1 + 1'b1;
  assign next_streak_tseq_c1 = !pair_c1 ? streak_tseq_c1 : line_ok_c1 && line_tseq_c1;

  // Symbols sent before the timing seed took effect carry the old tseq and take
  // the phase that the detector chose. The moments take a seeded pair only once
  // its filter window no longer reaches back across the move.
  wire seeded_c1 = line_tseq_c1 == next_tseq_c1;
  wire use_mid_c1 = !seeded_c1 && next_half_c1;
  wire clean_c1 = seeded_c1 && (next_streak_c1 == STREAK_CLEAN);

  assign ln_line_sym_o = line_sym_c0;
  assign ln_ch_o       = ch_c1;
  assign ln_run_o      = run_c1;
  assign ln_start_o    = start_c1;
  assign ln_pos_o      = next_pos_c1;
  assign ln_seeded_o   = seeded_c1;
  assign ln_clean_o    = clean_c1;
  assign ln_i_o        = use_mid_c1 ? line_mid_i_c1 : line_on_i_c1;
  assign ln_q_o        = use_mid_c1 ? line_mid_q_c1 : line_on_q_c1;

endmodule
