// Lane ingest
module rb_ing #(
    parameter LANE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [31:0] s_axis_tdata,
    input  wire [ 7:0] s_axis_tuser,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [31:0] rg_agc_i,
    output wire        ig_valid_o,
    output wire [ 4:0] ig_ch_o,
    output wire [ 1:0] ig_epoch_o,
    output wire [11:0] ig_i_o,
    output wire [11:0] ig_q_o,
    output wire        ig_lane_err_o
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"
  `include "rb_ing_coef.vh"

  localparam SMP_W = RB_SAMPLE_W;
  localparam CH_W = RB_LCH_W;
  localparam EP_W = RB_EPOCH_W;
  localparam NCH = RB_LANE_CH;
  localparam [0:0] LANE_BIT = (LANE != 0);
  localparam Q_LSB = 16;

  // log2 gain, signed, with GAIN_FRAC fraction bits
  localparam GAIN_W = 24;
  localparam GAIN_FRAC = 20;
  localparam EXP_W = GAIN_W - GAIN_FRAC;
  localparam MANT_W = RB_AGC_MANT_W + 1;
  localparam PROD_W = SMP_W + MANT_W;
  localparam SHIFT_W = 4;
  localparam [SHIFT_W-1:0] SHIFT_BASE = RB_AGC_MANT_FRAC;
  localparam ROUND_W = PROD_W + 1;
  localparam signed [ROUND_W-1:0] SMP_MAX = (1 << (SMP_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] SMP_MIN = -SMP_MAX;

  // power and update
  localparam AGC_T_W = 16;
  localparam TARGET_W = 2 * AGC_T_W + 1;
  localparam SQ_W = 2 * SMP_W;
  localparam POWER_W = SQ_W + 1;
  localparam ERR_W = TARGET_W + 1;
  localparam SUM_W = ERR_W + 1;
  localparam signed [SUM_W-1:0] SUM_MIN = -(4 << GAIN_FRAC);
  localparam signed [SUM_W-1:0] SUM_MAX = (6 << GAIN_FRAC) - 1;

  // clamp a wide signed value to the symmetric sample range
  function [SMP_W-1:0] saturate;
    input signed [ROUND_W-1:0] value;
    begin
      if (value > SMP_MAX) begin
        saturate = SMP_MAX[SMP_W-1:0];
      end else if (value < SMP_MIN) begin
        saturate = SMP_MIN[SMP_W-1:0];
      end else begin
        saturate = value[SMP_W-1:0];
      end
    end
  endfunction

  // accept stage
  reg run_q;
  reg lane_err_q;

  // spacing timer, one slot per clock of the last 32
  reg [CH_W-1:0] slot_q;
  reg [NCH-1:0] slot_used_q;
  reg [CH_W-1:0] slot_ch_q[0:NCH-1];
  reg [NCH-1:0] busy_q;

  // release the channel that entered 32 clocks ago
  wire [NCH-1:0] release_mask = slot_used_q[slot_q] ? ({{(NCH - 1) {1'b0}}, 1'b1} << slot_ch_q[slot_q]) :
      {NCH{1'b0}};
  wire [NCH-1:0] busy_now = busy_q & ~release_mask;

  // Hold a sample whose channel entered within the last 32 clocks by keeping tready low while
  // it is presented, so the lane never takes a sample it cannot pass on.
  wire [CH_W-1:0] cand_ch = s_axis_tuser[CH_W-1:0];
  wire [SMP_W-1:0] cand_i = s_axis_tdata[SMP_W-1:0];
  wire [SMP_W-1:0] cand_q = s_axis_tdata[Q_LSB+:SMP_W];
  wire in_lane = s_axis_tuser[CH_W] == LANE_BIT;
  wire cand_enabled = rg_ch_enable_i[cand_ch];
  wire cand_wait = s_axis_tvalid && in_lane && cand_enabled && busy_now[cand_ch];
  wire ready = run_q && !cand_wait;
  wire accept = s_axis_tvalid && ready;
  wire issue = accept && in_lane && cand_enabled;
  wire [NCH-1:0] issue_mask = issue ? ({{(NCH - 1) {1'b0}}, 1'b1} << cand_ch) : {NCH{1'b0}};

  // A sample whose rails both lie within the hold level leaves the gain as it is, so that a
  // silent channel does not drive the gain to its limit before the next burst.
  wire signed [SMP_W:0] hold_high = {
    {(SMP_W + 1 - RB_AGC_HOLD_W) {1'b0}}, rg_agc_i[RB_AGC_HOLD_LSB+:RB_AGC_HOLD_W]
  };
  wire signed [SMP_W:0] hold_low = -hold_high;
  wire signed [SMP_W:0] cand_i_wide = {cand_i[SMP_W-1], cand_i};
  wire signed [SMP_W:0] cand_q_wide = {cand_q[SMP_W-1], cand_q};
  wire cand_hold = (cand_i_wide <= hold_high) && (cand_i_wide >= hold_low) &&
      (cand_q_wide <= hold_high) && (cand_q_wide >= hold_low);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      lane_err_q  <= 1'b0;
      slot_q      <= {CH_W{1'b0}};
      slot_used_q <= {NCH{1'b0}};
      busy_q      <= {NCH{1'b0}};
    end else begin
      run_q               <= 1'b1;
      lane_err_q          <= accept && !in_lane;
      slot_q              <= slot_q + 1'b1;
      slot_used_q[slot_q] <= issue;
      busy_q              <= busy_now | issue_mask;
    end
  end

  always @(posedge clk) begin
    slot_ch_q[slot_q] <= cand_ch;
  end

  // tuser 7:6 and the tdata gaps carry nothing
  wire unused_lane_bits = &{1'b0, s_axis_tuser[7:6], s_axis_tdata[15:12], s_axis_tdata[31:28], rg_agc_i[23:21]};

  assign s_axis_tready = ready;
  assign ig_lane_err_o = lane_err_q;

  // issue stage, gain read
  reg             iss_valid_q;
  reg [ CH_W-1:0] iss_ch_q;
  reg [ EP_W-1:0] iss_epoch_q;
  reg [SMP_W-1:0] iss_i_q;
  reg [SMP_W-1:0] iss_q_q;
  reg             iss_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_q <= 1'b0;
    end else begin
      iss_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    iss_ch_q    <= cand_ch;
    iss_epoch_q <= rg_ch_epoch_i[cand_ch*EP_W+:EP_W];
    iss_i_q     <= cand_i;
    iss_q_q     <= cand_q;
    iss_hold_q  <= cand_hold;
  end

  // gain context
  wire [GAIN_W-1:0] gain_rdata;
  wire              gain_we;
  wire [  CH_W-1:0] gain_waddr;
  wire [GAIN_W-1:0] gain_wdata;

  rb_ram_1r1w #(
      .DEPTH(NCH),
      .WIDTH(GAIN_W)
  ) u_gain_ram (
      .clk        (clk),
      .ram_re_i   (iss_valid_q),
      .ram_raddr_i(iss_ch_q),
      .ram_rdata_o(gain_rdata),
      .ram_we_i   (gain_we),
      .ram_waddr_i(gain_waddr),
      .ram_wdata_i(gain_wdata)
  );

  // context stage
  reg             ctx_valid_q;
  reg [ CH_W-1:0] ctx_ch_q;
  reg [ EP_W-1:0] ctx_epoch_q;
  reg [SMP_W-1:0] ctx_i_q;
  reg [SMP_W-1:0] ctx_q_q;
  reg             ctx_hold_q;
  reg [  NCH-1:0] first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
    end else begin
      ctx_valid_q <= iss_valid_q;
    end
  end

  always @(posedge clk) begin
    ctx_ch_q    <= iss_ch_q;
    ctx_epoch_q <= iss_epoch_q;
    ctx_i_q     <= iss_i_q;
    ctx_q_q     <= iss_q_q;
    ctx_hold_q  <= iss_hold_q;
  end

  // drop stale or disabled items, start fresh on a channel's first visit
  wire ctx_ok = ctx_valid_q && rg_ch_enable_i[ctx_ch_q] &&
      (rg_ch_epoch_i[ctx_ch_q*EP_W+:EP_W] == ctx_epoch_q);
  wire [GAIN_W-1:0] ctx_gain = first_q[ctx_ch_q] ? {GAIN_W{1'b0}} : gain_rdata;
  wire [NCH-1:0] ctx_clear = ctx_ok ? ({{(NCH - 1) {1'b0}}, 1'b1} << ctx_ch_q) : {NCH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= {NCH{1'b1}};
    end else begin
      first_q <= (first_q & ~ctx_clear) | rg_ch_start_i;
    end
  end

  // split the gain into a shift and a mantissa
  wire signed [        EXP_W-1:0] ctx_exp = ctx_gain[GAIN_W-1:GAIN_FRAC];
  wire        [      SHIFT_W-1:0] ctx_shift = SHIFT_BASE - ctx_exp;
  wire        [RB_AGC_MANT_W-1:0] ctx_mant = rb_agc_mant(ctx_gain[GAIN_FRAC-1-:RB_AGC_INDEX_W]);

  // multiply stage
  reg                             mul_valid_q;
  reg         [         CH_W-1:0] mul_ch_q;
  reg         [         EP_W-1:0] mul_epoch_q;
  reg         [        SMP_W-1:0] mul_i_q;
  reg         [        SMP_W-1:0] mul_q_q;
  reg         [       MANT_W-1:0] mul_mant_q;
  reg         [      SHIFT_W-1:0] mul_shift_q;
  reg         [       GAIN_W-1:0] mul_gain_q;
  reg                             mul_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= ctx_ok;
    end
  end

  always @(posedge clk) begin
    mul_ch_q    <= ctx_ch_q;
    mul_epoch_q <= ctx_epoch_q;
    mul_i_q     <= ctx_i_q;
    mul_q_q     <= ctx_q_q;
    mul_mant_q  <= {1'b0, ctx_mant};
    mul_shift_q <= ctx_shift;
    mul_gain_q  <= ctx_gain;
    mul_hold_q  <= ctx_hold_q;
  end

  // scale stage
  reg               scl_valid_q;
  reg [   CH_W-1:0] scl_ch_q;
  reg [   EP_W-1:0] scl_epoch_q;
  reg [ PROD_W-1:0] scl_i_q;
  reg [ PROD_W-1:0] scl_q_q;
  reg [SHIFT_W-1:0] scl_shift_q;
  reg [ GAIN_W-1:0] scl_gain_q;
  reg               scl_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scl_valid_q <= 1'b0;
    end else begin
      scl_valid_q <= mul_valid_q;
    end
  end

  always @(posedge clk) begin
    scl_ch_q    <= mul_ch_q;
    scl_epoch_q <= mul_epoch_q;
    scl_i_q     <= $signed(mul_i_q) * $signed(mul_mant_q);
    scl_q_q     <= $signed(mul_q_q) * $signed(mul_mant_q);
    scl_shift_q <= mul_shift_q;
    scl_gain_q  <= mul_gain_q;
    scl_hold_q  <= mul_hold_q;
  end

  // round and shift
  wire signed [ROUND_W-1:0] scl_half = $signed(
      {{(ROUND_W - 1) {1'b0}}, 1'b1} << (scl_shift_q - 1'b1)
  );
  wire signed [ROUND_W-1:0] scl_i_round = ($signed(scl_i_q) + scl_half) >>> scl_shift_q;
  wire signed [ROUND_W-1:0] scl_q_round = ($signed(scl_q_q) + scl_half) >>> scl_shift_q;

  reg rnd_valid_q;
  reg [CH_W-1:0] rnd_ch_q;
  reg [EP_W-1:0] rnd_epoch_q;
  reg [ROUND_W-1:0] rnd_i_q;
  reg [ROUND_W-1:0] rnd_q_q;
  reg [GAIN_W-1:0] rnd_gain_q;
  reg rnd_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rnd_valid_q <= 1'b0;
    end else begin
      rnd_valid_q <= scl_valid_q;
    end
  end

  always @(posedge clk) begin
    rnd_ch_q    <= scl_ch_q;
    rnd_epoch_q <= scl_epoch_q;
    rnd_i_q     <= scl_i_round;
    rnd_q_q     <= scl_q_round;
    rnd_gain_q  <= scl_gain_q;
    rnd_hold_q  <= scl_hold_q;
  end

  // saturate to the output stage
  reg              out_valid_q;
  reg [  CH_W-1:0] out_ch_q;
  reg [  EP_W-1:0] out_epoch_q;
  reg [ SMP_W-1:0] out_i_q;
  reg [ SMP_W-1:0] out_q_q;
  reg [GAIN_W-1:0] out_gain_q;
  reg              out_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= rnd_valid_q;
    end
  end

  always @(posedge clk) begin
    out_ch_q    <= rnd_ch_q;
    out_epoch_q <= rnd_epoch_q;
    out_i_q     <= saturate(rnd_i_q);
    out_q_q     <= saturate(rnd_q_q);
    out_gain_q  <= rnd_gain_q;
    out_hold_q  <= rnd_hold_q;
  end

  assign ig_valid_o = out_valid_q;
  assign ig_ch_o    = out_ch_q;
  assign ig_epoch_o = out_epoch_q;
  assign ig_i_o     = out_i_q;
  assign ig_q_o     = out_q_q;

  // twice the target power, one per rail, from a registered copy of the target
  reg  [ TARGET_W-1:0] target_q;
  reg  [  AGC_T_W-1:0] agc_target_q;
  wire [2*AGC_T_W-1:0] agc_square = agc_target_q * agc_target_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_target_q <= {AGC_T_W{1'b0}};
      target_q     <= {TARGET_W{1'b0}};
    end else begin
      agc_target_q <= rg_agc_i[RB_AGC_TARGET_LSB+:AGC_T_W];
      target_q     <= {agc_square, 1'b0};
    end
  end

  // power stage
  reg              pwr_valid_q;
  reg [  CH_W-1:0] pwr_ch_q;
  reg [  SQ_W-1:0] pwr_i_q;
  reg [  SQ_W-1:0] pwr_q_q;
  reg [GAIN_W-1:0] pwr_gain_q;
  reg              pwr_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_valid_q <= 1'b0;
    end else begin
      pwr_valid_q <= out_valid_q;
    end
  end

  always @(posedge clk) begin
    pwr_ch_q   <= out_ch_q;
    pwr_i_q    <= $signed(out_i_q) * $signed(out_i_q);
    pwr_q_q    <= $signed(out_q_q) * $signed(out_q_q);
    pwr_gain_q <= out_gain_q;
    pwr_hold_q <= out_hold_q;
  end

  // error stage
  reg                upd_valid_q;
  reg  [   CH_W-1:0] upd_ch_q;
  reg  [  ERR_W-1:0] upd_err_q;
  reg  [ GAIN_W-1:0] upd_gain_q;
  reg                upd_hold_q;

  wire [POWER_W-1:0] pwr_sum = {1'b0, pwr_i_q} + {1'b0, pwr_q_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= pwr_valid_q;
    end
  end

  always @(posedge clk) begin
    upd_ch_q   <= pwr_ch_q;
    upd_err_q  <= {1'b0, target_q} - {{(ERR_W - POWER_W) {1'b0}}, pwr_sum};
    upd_gain_q <= pwr_gain_q;
    upd_hold_q <= pwr_hold_q;
  end

  // move the log gain by the shifted power error and keep it in range
  wire [RB_LOOP_SHIFT_W-1:0] agc_shift = rg_agc_i[RB_AGC_SHIFT_LSB+:RB_LOOP_SHIFT_W];
  wire signed [ERR_W-1:0] upd_step = $signed(upd_err_q) >>> agc_shift;
  wire signed [SUM_W-1:0] upd_sum = {{(SUM_W - GAIN_W) {upd_gain_q[GAIN_W-1]}}, upd_gain_q} +
      {upd_step[ERR_W-1], upd_step};
  /* verilator lint_off UNUSEDSIGNAL */
  // the clamped gain fits its context width
  wire signed [SUM_W-1:0] upd_clamped = (upd_sum > SUM_MAX) ? SUM_MAX : (upd_sum < SUM_MIN) ? SUM_MIN : upd_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gain_we    = upd_valid_q;
  assign gain_waddr = upd_ch_q;
  assign gain_wdata = upd_hold_q ? upd_gain_q : upd_clamped[GAIN_W-1:0];

endmodule
