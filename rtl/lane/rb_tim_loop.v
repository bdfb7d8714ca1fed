// Gardner detector and timing loop filter
module rb_tim_loop (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  31:0] rg_ch_enable_i,
    input  wire [  31:0] rg_ch_start_i,
    input  wire [  63:0] rg_ch_epoch_i,
    input  wire [1023:0] rg_ch_step_i,
    input  wire [  31:0] rg_tim_loop_i,
    input  wire          tm_valid_i,
    input  wire [   4:0] tm_ch_i,
    input  wire [   1:0] tm_epoch_i,
    input  wire          tm_phase_i,
    input  wire          tm_tseq_i,
    input  wire [  11:0] tm_i_i,
    input  wire [  11:0] tm_q_i,
    output wire          lp_step_valid_o,
    output wire [   4:0] lp_step_ch_o,
    output wire [  31:0] lp_step_o
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  localparam SMP_W = RB_SAMPLE_W;
  localparam PAIR_W = 2 * SMP_W;
  localparam CH_W = RB_LCH_W;
  localparam EP_W = RB_EPOCH_W;
  localparam NCH = RB_LANE_CH;
  localparam STEP_W = 32;
  localparam SHIFT_W = RB_LOOP_SHIFT_W;

  // history: last on-time and mid outputs, their valid flags and seed toggles
  localparam HIST_ON = 0;
  localparam HIST_MID = HIST_ON + PAIR_W;
  localparam HIST_ON_OK = HIST_MID + PAIR_W;
  localparam HIST_MID_OK = HIST_ON_OK + 1;
  localparam HIST_ON_TSEQ = HIST_MID_OK + 1;
  localparam HIST_MID_TSEQ = HIST_ON_TSEQ + 1;
  localparam HIST_W = HIST_MID_TSEQ + 1;

  // the error is scaled by the nominal step, so the loop gains are in symbols at every rate
  localparam DIFF_W = SMP_W + 1;
  localparam PROD_W = SMP_W + DIFF_W;
  localparam ERR_W = PROD_W + 1;
  localparam NOM_HI_W = 16;
  localparam ERR_SHIFT = 4;
  localparam SCALED_W = ERR_W + NOM_HI_W + 1;
  localparam U_W = SCALED_W - ERR_SHIFT;
  localparam INT_W = STEP_W + 2;
  localparam ACC_W = U_W + 2;
  localparam TOT_W = ACC_W + 1;
  localparam LIMIT_SHIFT = 2;
  localparam [STEP_W:0] STEP_MAX = {1'b0, {STEP_W{1'b1}}};
  localparam [STEP_W:0] STEP_MIN = 1;

  // read stage
  reg              rd_valid_q;
  reg [  CH_W-1:0] rd_ch_q;
  reg [  EP_W-1:0] rd_epoch_q;
  reg              rd_mid_q;
  reg              rd_tseq_q;
  reg [PAIR_W-1:0] rd_smp_q;
  reg [STEP_W-1:0] rd_nom_q;
  reg [   NCH-1:0] first_hist_q;
  reg [   NCH-1:0] first_int_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= tm_valid_i;
    end
  end

  always @(posedge clk) begin
    rd_ch_q    <= tm_ch_i;
    rd_epoch_q <= tm_epoch_i;
    rd_mid_q   <= tm_phase_i;
    rd_tseq_q  <= tm_tseq_i;
    rd_smp_q   <= {tm_q_i, tm_i_i};
    rd_nom_q   <= rg_ch_step_i[tm_ch_i*STEP_W+:STEP_W];
  end

  // output history and integrator contexts
  wire [HIST_W-1:0] hist_rdata;
  wire [ INT_W-1:0] int_rdata;
  wire              rd_ok;
  wire [HIST_W-1:0] rd_hist_new;
  wire              int_we;
  wire [  CH_W-1:0] int_waddr;
  wire [ INT_W-1:0] int_wdata;

  rb_ram_1r1w #(
      .DEPTH(NCH),
      .WIDTH(HIST_W)
  ) u_hist_ram (
      .clk        (clk),
      .ram_re_i   (tm_valid_i),
      .ram_raddr_i(tm_ch_i),
      .ram_rdata_o(hist_rdata),
      .ram_we_i   (rd_ok),
      .ram_waddr_i(rd_ch_q),
      .ram_wdata_i(rd_hist_new)
  );

  rb_ram_1r1w #(
      .DEPTH(NCH),
      .WIDTH(INT_W)
  ) u_int_ram (
      .clk        (clk),
      .ram_re_i   (tm_valid_i),
      .ram_raddr_i(tm_ch_i),
      .ram_rdata_o(int_rdata),
      .ram_we_i   (int_we),
      .ram_waddr_i(int_waddr),
      .ram_wdata_i(int_wdata)
  );

  assign rd_ok = rd_valid_q && rg_ch_enable_i[rd_ch_q] &&
      (rg_ch_epoch_i[rd_ch_q*EP_W+:EP_W] == rd_epoch_q);
  wire rd_on = rd_ok && !rd_mid_q;
  wire [HIST_W-1:0] rd_hist = first_hist_q[rd_ch_q] ? {HIST_W{1'b0}} : hist_rdata;

  // Restart the integrator at the first on-time output after a seed's move. Before the move it
  // holds the pull-in from the old phase, which a long run of equal symbols, with no Gardner
  // error to work it off, would carry to the end of the burst as a false clock offset.
  wire rd_moved = rd_hist[HIST_ON_OK] && (rd_hist[HIST_ON_TSEQ] != rd_tseq_q);
  wire [INT_W-1:0] rd_int = (first_int_q[rd_ch_q] || rd_moved) ? {INT_W{1'b0}} : int_rdata;

  wire [NCH-1:0] rd_mask = {{(NCH - 1) {1'b0}}, 1'b1} << rd_ch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_hist_q <= {NCH{1'b1}};
      first_int_q  <= {NCH{1'b1}};
    end else begin
      first_hist_q <= (first_hist_q & ~(rd_ok ? rd_mask : {NCH{1'b0}})) | rg_ch_start_i;
      first_int_q  <= (first_int_q & ~(rd_on ? rd_mask : {NCH{1'b0}})) | rg_ch_start_i;
    end
  end

  // store this output, update only from on-time k, mid k and on-time k+1 of one seed
  wire [PAIR_W-1:0] rd_on_prev = rd_hist[HIST_ON+:PAIR_W];
  wire [PAIR_W-1:0] rd_mid_prev = rd_hist[HIST_MID+:PAIR_W];
  wire rd_update = rd_hist[HIST_ON_OK] && rd_hist[HIST_MID_OK] &&
      (rd_hist[HIST_ON_TSEQ] == rd_tseq_q) && (rd_hist[HIST_MID_TSEQ] == rd_tseq_q);

  assign rd_hist_new = rd_mid_q ?
      {rd_tseq_q, rd_hist[HIST_ON_TSEQ], 1'b1, rd_hist[HIST_ON_OK], rd_smp_q, rd_on_prev} :
      {rd_hist[HIST_MID_TSEQ], rd_tseq_q, rd_hist[HIST_MID_OK], 1'b1, rd_mid_prev, rd_smp_q};

  // difference stage
  reg              dif_valid_q;
  reg [  CH_W-1:0] dif_ch_q;
  reg [  EP_W-1:0] dif_epoch_q;
  reg              dif_update_q;
  reg [DIFF_W-1:0] dif_i_q;
  reg [DIFF_W-1:0] dif_q_q;
  reg [ SMP_W-1:0] dif_mid_i_q;
  reg [ SMP_W-1:0] dif_mid_q_q;
  reg [ INT_W-1:0] dif_int_q;
  reg [STEP_W-1:0] dif_nom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dif_valid_q <= 1'b0;
    end else begin
      dif_valid_q <= rd_on;
    end
  end

  always @(posedge clk) begin
    dif_ch_q     <= rd_ch_q;
    dif_epoch_q  <= rd_epoch_q;
    dif_update_q <= rd_update;
    dif_i_q      <= $signed(rd_smp_q[0+:SMP_W]) - $signed(rd_on_prev[0+:SMP_W]);
    dif_q_q      <= $signed(rd_smp_q[SMP_W+:SMP_W]) - $signed(rd_on_prev[SMP_W+:SMP_W]);
    dif_mid_i_q  <= rd_mid_prev[0+:SMP_W];
    dif_mid_q_q  <= rd_mid_prev[SMP_W+:SMP_W];
    dif_int_q    <= rd_int;
    dif_nom_q    <= rd_nom_q;
  end

  // product stage
  reg              prd_valid_q;
  reg [  CH_W-1:0] prd_ch_q;
  reg [  EP_W-1:0] prd_epoch_q;
  reg              prd_update_q;
  reg [PROD_W-1:0] prd_i_q;
  reg [PROD_W-1:0] prd_q_q;
  reg [ INT_W-1:0] prd_int_q;
  reg [STEP_W-1:0] prd_nom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prd_valid_q <= 1'b0;
    end else begin
      prd_valid_q <= dif_valid_q;
    end
  end

  always @(posedge clk) begin
    prd_ch_q     <= dif_ch_q;
    prd_epoch_q  <= dif_epoch_q;
    prd_update_q <= dif_update_q;
    prd_i_q      <= $signed(dif_mid_i_q) * $signed(dif_i_q);
    prd_q_q      <= $signed(dif_mid_q_q) * $signed(dif_q_q);
    prd_int_q    <= dif_int_q;
    prd_nom_q    <= dif_nom_q;
  end

  // Gardner error stage
  reg              err_valid_q;
  reg [  CH_W-1:0] err_ch_q;
  reg [  EP_W-1:0] err_epoch_q;
  reg              err_update_q;
  reg [ ERR_W-1:0] err_q;
  reg [ INT_W-1:0] err_int_q;
  reg [STEP_W-1:0] err_nom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= prd_valid_q;
    end
  end

  always @(posedge clk) begin
    err_ch_q     <= prd_ch_q;
    err_epoch_q  <= prd_epoch_q;
    err_update_q <= prd_update_q;
    err_q        <= $signed(prd_i_q) + $signed(prd_q_q);
    err_int_q    <= prd_int_q;
    err_nom_q    <= prd_nom_q;
  end

  // scale by the nominal step
  /* verilator lint_off UNUSEDSIGNAL */
  // the fraction bits below the error shift are dropped
  wire signed [SCALED_W-1:0] err_scaled = $signed(
      err_q
  ) * $signed(
      {1'b0, err_nom_q[STEP_W-1-:NOM_HI_W]}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg scl_valid_q;
  reg [CH_W-1:0] scl_ch_q;
  reg [EP_W-1:0] scl_epoch_q;
  reg scl_update_q;
  reg [U_W-1:0] scl_u_q;
  reg [INT_W-1:0] scl_int_q;
  reg [STEP_W-1:0] scl_nom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scl_valid_q <= 1'b0;
    end else begin
      scl_valid_q <= err_valid_q;
    end
  end

  always @(posedge clk) begin
    scl_ch_q     <= err_ch_q;
    scl_epoch_q  <= err_epoch_q;
    scl_update_q <= err_update_q;
    scl_u_q      <= err_scaled[SCALED_W-1:ERR_SHIFT];
    scl_int_q    <= err_int_q;
    scl_nom_q    <= err_nom_q;
  end

  // proportional and integral terms, and the integrator limit
  wire [SHIFT_W-1:0] kp_shift = rg_tim_loop_i[RB_TIM_KP_LSB+:SHIFT_W];
  wire [SHIFT_W-1:0] ki_shift = rg_tim_loop_i[RB_TIM_KI_LSB+:SHIFT_W];
  wire [SHIFT_W-1:0] clamp_shift = rg_tim_loop_i[RB_TIM_CLAMP_LSB+:SHIFT_W];
  wire signed [U_W-1:0] scl_prop_all = $signed(scl_u_q) >>> kp_shift;
  wire signed [U_W-1:0] scl_inc_all = $signed(scl_u_q) >>> ki_shift;
  wire [U_W-1:0] scl_prop = scl_update_q ? scl_prop_all : {U_W{1'b0}};
  wire [U_W-1:0] scl_inc = scl_update_q ? scl_inc_all : {U_W{1'b0}};
  wire unused_loop_bits = &{1'b0, rg_tim_loop_i[31:21], rg_tim_loop_i[15:13], rg_tim_loop_i[7:5]};

  reg acc_valid_q;
  reg [CH_W-1:0] acc_ch_q;
  reg [EP_W-1:0] acc_epoch_q;
  reg [U_W-1:0] acc_prop_q;
  reg [U_W-1:0] acc_inc_q;
  reg [INT_W-1:0] acc_int_q;
  reg [STEP_W-1:0] acc_limit_q;
  reg [STEP_W-1:0] acc_nom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= scl_valid_q;
    end
  end

  always @(posedge clk) begin
    acc_ch_q    <= scl_ch_q;
    acc_epoch_q <= scl_epoch_q;
    acc_prop_q  <= scl_prop;
    acc_inc_q   <= scl_inc;
    acc_int_q   <= scl_int_q;
    acc_limit_q <= scl_nom_q >> clamp_shift;
    acc_nom_q   <= scl_nom_q;
  end

  // integrate, and add the proportional term to the nominal step
  wire signed [ ACC_W-1:0] acc_int_wide = {{(ACC_W - INT_W) {acc_int_q[INT_W-1]}}, acc_int_q};
  wire signed [ ACC_W-1:0] acc_inc_wide = {{(ACC_W - U_W) {acc_inc_q[U_W-1]}}, acc_inc_q};
  wire signed [ ACC_W-1:0] acc_prop_wide = {{(ACC_W - U_W) {acc_prop_q[U_W-1]}}, acc_prop_q};
  wire signed [ ACC_W-1:0] acc_nom_wide = {{(ACC_W - STEP_W) {1'b0}}, acc_nom_q};
  reg                      clp_valid_q;
  reg         [  CH_W-1:0] clp_ch_q;
  reg         [  EP_W-1:0] clp_epoch_q;
  reg         [ ACC_W-1:0] clp_sum_q;
  reg         [ ACC_W-1:0] clp_base_q;
  reg         [STEP_W-1:0] clp_limit_q;
  reg         [STEP_W-1:0] clp_nom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clp_valid_q <= 1'b0;
    end else begin
      clp_valid_q <= acc_valid_q;
    end
  end

  always @(posedge clk) begin
    clp_ch_q    <= acc_ch_q;
    clp_epoch_q <= acc_epoch_q;
    clp_sum_q   <= acc_int_wide + acc_inc_wide;
    clp_base_q  <= acc_nom_wide + acc_prop_wide;
    clp_limit_q <= acc_limit_q;
    clp_nom_q   <= acc_nom_q;
  end

  // keep the integrator within the clamp
  wire signed [ACC_W-1:0] clp_pos = {{(ACC_W - STEP_W) {1'b0}}, clp_limit_q};
  wire signed [ACC_W-1:0] clp_neg = -clp_pos;
  /* verilator lint_off UNUSEDSIGNAL */
  // after the clamp the integrator fits its context width
  wire signed [ACC_W-1:0] clp_int = ($signed(
      clp_sum_q
  ) > clp_pos) ? clp_pos : ($signed(
      clp_sum_q
  ) < clp_neg) ? clp_neg : $signed(
      clp_sum_q
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg tot_valid_q;
  reg [CH_W-1:0] tot_ch_q;
  reg [EP_W-1:0] tot_epoch_q;
  reg [INT_W-1:0] tot_int_q;
  reg [ACC_W-1:0] tot_base_q;
  reg [STEP_W-1:0] tot_nom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tot_valid_q <= 1'b0;
    end else begin
      tot_valid_q <= clp_valid_q;
    end
  end

  always @(posedge clk) begin
    tot_ch_q    <= clp_ch_q;
    tot_epoch_q <= clp_epoch_q;
    tot_int_q   <= clp_int[INT_W-1:0];
    tot_base_q  <= clp_base_q;
    tot_nom_q   <= clp_nom_q;
  end

  // keep the step within a quarter of the nominal step
  wire [ STEP_W:0] tot_quarter = {1'b0, tot_nom_q >> LIMIT_SHIFT};
  wire [ STEP_W:0] tot_high = {1'b0, tot_nom_q} + tot_quarter;
  wire [ STEP_W:0] tot_low = {1'b0, tot_nom_q} - tot_quarter;

  reg              wr_valid_q;
  reg  [ CH_W-1:0] wr_ch_q;
  reg  [ EP_W-1:0] wr_epoch_q;
  reg  [INT_W-1:0] wr_int_q;
  reg  [TOT_W-1:0] wr_step_q;
  reg  [ STEP_W:0] wr_high_q;
  reg  [ STEP_W:0] wr_low_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= tot_valid_q;
    end
  end

  always @(posedge clk) begin
    wr_ch_q <= tot_ch_q;
    wr_epoch_q <= tot_epoch_q;
    wr_int_q <= tot_int_q;
    wr_step_q  <= {tot_base_q[ACC_W-1], tot_base_q} + {{(TOT_W - INT_W) {tot_int_q[INT_W-1]}}, tot_int_q};
    wr_high_q <= (tot_high > STEP_MAX) ? STEP_MAX : tot_high;
    wr_low_q <= (tot_low < STEP_MIN) ? STEP_MIN : tot_low;
  end

  // clamp the step and write it, unless the channel restarted meanwhile
  wire signed [TOT_W-1:0] wr_high = {{(TOT_W - STEP_W - 1) {1'b0}}, wr_high_q};
  wire signed [TOT_W-1:0] wr_low = {{(TOT_W - STEP_W - 1) {1'b0}}, wr_low_q};
  /* verilator lint_off UNUSEDSIGNAL */
  // after the clamp the step fits 32 bits
  wire signed [TOT_W-1:0] wr_step = ($signed(
      wr_step_q
  ) > wr_high) ? wr_high : ($signed(
      wr_step_q
  ) < wr_low) ? wr_low : $signed(
      wr_step_q
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_ok = wr_valid_q && rg_ch_enable_i[wr_ch_q] &&
      (rg_ch_epoch_i[wr_ch_q*EP_W+:EP_W] == wr_epoch_q);

  assign int_we          = wr_ok;
  assign int_waddr       = wr_ch_q;
  assign int_wdata       = wr_int_q;
  assign lp_step_valid_o = wr_ok;
  assign lp_step_ch_o    = wr_ch_q;
  assign lp_step_o       = wr_step[STEP_W-1:0];

endmodule
