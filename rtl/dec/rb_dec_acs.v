// Decoder add-compare-select array
module rb_dec_acs #(
    parameter PM_W  = 10,
    parameter IDX_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    // chunk waiting at the ACS
    input  wire             ac_valid_i,
    input  wire             ac_final_i,
    input  wire [      5:0] ac_ch_i,
    input  wire [IDX_W-1:0] ac_idx_i,
    input  wire [      1:0] ac_bank_free_i,
    output wire             ac_take_o,
    output wire             ac_bank_o,
    output wire             ac_wait_bank_o,
    // start metrics
    input  wire             pf_req_i,
    input  wire             pf_first_i,
    input  wire [      5:0] pf_ch_i,
    input  wire [IDX_W-1:0] pf_idx_i,
    output wire             pf_busy_o,
    // soft words
    input  wire             sw_valid_i,
    input  wire [     31:0] sw_data_i,
    output wire             sw_pop_o,
    // survivor writes
    output wire             sv_we_even_o,
    output wire             sv_we_odd_o,
    output wire [      8:0] sv_addr_o,
    output wire [     63:0] sv_data_o,
    // hard decisions and erasures
    output wire             hd_we_o,
    output wire [      5:0] hd_addr_o,
    output wire [     31:0] hd_data_o,
    // progress
    output wire             ac_saved_o,
    output wire [IDX_W-1:0] ac_saved_idx_o,
    output wire             ac_done_o,
    output wire [IDX_W-1:0] ac_done_idx_o,
    output wire [      5:0] ac_best_o
);

  `include "rb_defs.vh"

  localparam BM_W = 6;
  localparam [PM_W-1:0] PM_FAR = {2'b11, {(PM_W - 2) {1'b0}}};
  localparam [8:0] STEPS_FULL = RB_CHUNK + RB_OVERLAP - 1;
  localparam [8:0] STEPS_FINAL = RB_CHUNK + RB_TAIL - 1;
  localparam [8:0] SAVE_STEP = RB_CHUNK - 1;
  localparam [8:0] BANK_ROWS = (RB_CHUNK + RB_OVERLAP) / 2;

  // coded bits of the branch into state n from its even predecessor
  function automatic [1:0] branch_code;
    input [5:0] state;
    reg [6:0] shift;
    begin
      shift = {state, 1'b0};
      branch_code[0] = ^(shift & 7'b1111001);
      branch_code[1] = ^(shift & 7'b1011011);
    end
  endfunction

  // step feed
  reg                       feed_active_q;
  reg         [        8:0] feed_step_q;
  reg                       feed_final_q;
  reg         [        5:0] feed_ch_q;
  reg         [  IDX_W-1:0] feed_idx_q;
  reg                       feed_bank_q;
  reg                       next_bank_q;
  wire        [        8:0] feed_last;
  wire                      feed_issue;
  wire                      feed_end;
  wire        [        7:0] step_soft;
  wire signed [        3:0] soft0;
  wire signed [        3:0] soft1;
  reg         [       13:0] hk_hard_q;
  reg         [       13:0] hk_kept_q;
  wire        [       15:0] hk_hard_next;
  wire        [       15:0] hk_kept_next;

  // start metrics slot
  reg                       pf_read_q;
  reg                       pf_init_q;
  reg         [  IDX_W-1:0] pf_idx_q;
  reg                       slot_valid_q;
  reg         [  IDX_W-1:0] slot_idx_q;
  reg         [64*PM_W-1:0] slot_q;
  wire        [64*PM_W-1:0] pm_rdata;
  wire        [64*PM_W-1:0] init_pm;

  // branch metric stage
  reg                       bm_valid_q;
  reg                       bm_first_q;
  reg                       bm_last_q;
  reg                       bm_save_q;
  reg         [        8:0] bm_step_q;
  reg                       bm_bank_q;
  reg                       bm_final_q;
  reg         [        5:0] bm_ch_q;
  reg         [  IDX_W-1:0] bm_idx_q;
  reg         [ 4*BM_W-1:0] bm_q;

  // ACS stage
  reg         [64*PM_W-1:0] pm_q;
  wire        [64*PM_W-1:0] pm_in;
  wire        [64*PM_W-1:0] pm_next;
  wire        [       63:0] decision;
  reg                       dec_valid_q;
  reg                       dec_odd_q;
  reg         [        8:0] dec_addr_q;
  reg         [       63:0] dec_q;
  reg                       save_q;
  reg         [        5:0] save_ch_q;
  reg         [  IDX_W-1:0] save_idx_q;
  reg                       end_q;
  reg                       end_final_q;
  reg         [  IDX_W-1:0] end_idx_q;

  // best state search
  reg                       best1_valid_q;
  reg                       best1_final_q;
  reg         [  IDX_W-1:0] best1_idx_q;
  reg         [16*PM_W-1:0] best1_pm_q;
  reg         [   16*6-1:0] best1_st_q;
  reg                       best2_valid_q;
  reg                       best2_final_q;
  reg         [  IDX_W-1:0] best2_idx_q;
  reg         [ 4*PM_W-1:0] best2_pm_q;
  reg         [    4*6-1:0] best2_st_q;
  reg                       best3_valid_q;
  reg         [  IDX_W-1:0] best3_idx_q;
  reg         [        5:0] best3_st_q;
  wire        [16*PM_W-1:0] best1_pm;
  wire        [   16*6-1:0] best1_st;
  wire        [ 4*PM_W-1:0] best2_pm;
  wire        [    4*6-1:0] best2_st;
  wire        [        5:0] best3_st;
  // The last search level needs only the state.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [   PM_W-1:0] best3_pm;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar n, g;

  // take the next chunk when its metrics are in and its bank is free
  assign ac_take_o = !feed_active_q && ac_valid_i && slot_valid_q &&
                     (slot_idx_q == ac_idx_i) && ac_bank_free_i[next_bank_q];
  assign ac_wait_bank_o = !feed_active_q && ac_valid_i && slot_valid_q &&
                          (slot_idx_q == ac_idx_i) && !ac_bank_free_i[next_bank_q];
  assign ac_bank_o = next_bank_q;

  // feed one step a clock from the soft words
  assign feed_last = feed_final_q ? STEPS_FINAL : STEPS_FULL;
  assign feed_issue = feed_active_q && sw_valid_i;
  assign feed_end = feed_issue && (feed_step_q == feed_last);
  assign step_soft = sw_data_i[feed_step_q[1:0]*RB_STEP_W+:RB_STEP_W];
  assign soft0 = step_soft[3:0];
  assign soft1 = step_soft[7:4];
  assign sw_pop_o = feed_issue && ((feed_step_q[1:0] == 2'd3) || feed_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active_q <= 1'b0;
      feed_step_q   <= 9'd0;
      feed_final_q  <= 1'b0;
      feed_ch_q     <= 6'd0;
      feed_idx_q    <= {IDX_W{1'b0}};
      feed_bank_q   <= 1'b0;
      next_bank_q   <= 1'b0;
    end else if (ac_take_o) begin
      feed_active_q <= 1'b1;
      feed_step_q   <= 9'd0;
      feed_final_q  <= ac_final_i;
      feed_ch_q     <= ac_ch_i;
      feed_idx_q    <= ac_idx_i;
      feed_bank_q   <= next_bank_q;
      next_bank_q   <= !next_bank_q;
    end else if (feed_issue) begin
      feed_step_q <= feed_step_q + 9'd1;
      if (feed_end) begin
        feed_active_q <= 1'b0;
      end
    end
  end

  // collect hard decisions and erasure flags of the kept steps
  assign hk_hard_next = {soft1[3], soft0[3], hk_hard_q};
  assign hk_kept_next = {(soft1 != 4'sd0), (soft0 != 4'sd0), hk_kept_q};
  always @(posedge clk) begin
    if (feed_issue) begin
      hk_hard_q <= hk_hard_next[15:2];
      hk_kept_q <= hk_kept_next[15:2];
    end
  end

  reg        hd_we_q;
  reg [ 5:0] hd_addr_q;
  reg [31:0] hd_data_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_we_q <= 1'b0;
    end else begin
      hd_we_q <= feed_issue && (feed_step_q[2:0] == 3'd7) && !feed_step_q[8];
    end
  end
  always @(posedge clk) begin
    if (feed_issue) begin
      hd_addr_q <= {feed_bank_q, feed_step_q[7:3]};
      hd_data_q <= {hk_kept_next, hk_hard_next};
    end
  end
  assign hd_we_o   = hd_we_q;
  assign hd_addr_o = hd_addr_q;
  assign hd_data_o = hd_data_q;

  // branch metrics for the four codes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_valid_q <= 1'b0;
    end else begin
      bm_valid_q <= feed_issue;
    end
  end
  always @(posedge clk) begin
    if (feed_issue) begin
      bm_first_q <= (feed_step_q == 9'd0);
      bm_last_q  <= feed_end;
      bm_save_q  <= !feed_final_q && (feed_step_q == SAVE_STEP);
      bm_step_q  <= feed_step_q;
      bm_bank_q  <= feed_bank_q;
      bm_final_q <= feed_final_q;
      bm_ch_q    <= feed_ch_q;
      bm_idx_q   <= feed_idx_q;
      bm_q[0*BM_W+:BM_W] <= {{2{soft0[3]}}, soft0} + {{2{soft1[3]}}, soft1};
      bm_q[1*BM_W+:BM_W] <= {{2{soft1[3]}}, soft1} - {{2{soft0[3]}}, soft0};
      bm_q[2*BM_W+:BM_W] <= {{2{soft0[3]}}, soft0} - {{2{soft1[3]}}, soft1};
      bm_q[3*BM_W+:BM_W] <= -({{2{soft0[3]}}, soft0} + {{2{soft1[3]}}, soft1});
    end
  end

  // The other states start 256 below state 0, more than a path gains in the six steps before
  // every state is reached from state 0, so no path from them survives.
  assign init_pm = {{63{PM_FAR}}, {PM_W{1'b0}}};

  // read the saved metrics or load the start metrics
  rb_ram_1r1w #(
      .DEPTH(RB_STATES),
      .WIDTH(64 * PM_W)
  ) u_pm_ram (
      .clk        (clk),
      .ram_re_i   (pf_req_i && !pf_first_i),
      .ram_raddr_i(pf_ch_i),
      .ram_rdata_o(pm_rdata),
      .ram_we_i   (save_q),
      .ram_waddr_i(save_ch_q),
      .ram_wdata_i(pm_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_read_q    <= 1'b0;
      pf_init_q    <= 1'b0;
      pf_idx_q     <= {IDX_W{1'b0}};
      slot_valid_q <= 1'b0;
      slot_idx_q   <= {IDX_W{1'b0}};
    end else begin
      pf_read_q <= pf_req_i;
      pf_init_q <= pf_first_i;
      if (pf_req_i) begin
        pf_idx_q <= pf_idx_i;
      end
      if (pf_read_q) begin
        slot_valid_q <= 1'b1;
        slot_idx_q   <= pf_idx_q;
      end else if (bm_valid_q && bm_first_q) begin
        slot_valid_q <= 1'b0;
      end
    end
  end
  always @(posedge clk) begin
    if (pf_read_q) begin
      slot_q <= pf_init_q ? init_pm : pm_rdata;
    end
  end
  assign pf_busy_o = pf_read_q || slot_valid_q;

  // add, compare and select for every state
  assign pm_in = bm_first_q ? slot_q : pm_q;
  generate
    for (n = 0; n < 64; n = n + 1) begin : g_state
      localparam [5:0] STATE = n;
      localparam [1:0] CODE = branch_code(STATE);
      localparam PRED0 = (n % 32) * 2;
      localparam PRED1 = PRED0 + 1;
      wire [PM_W-1:0] bm0 = {{(PM_W - BM_W) {bm_q[CODE*BM_W+BM_W-1]}}, bm_q[CODE*BM_W+:BM_W]};
      wire [PM_W-1:0] bm1 = {
        {(PM_W - BM_W) {bm_q[(3-CODE)*BM_W+BM_W-1]}}, bm_q[(3-CODE)*BM_W+:BM_W]
      };
      wire [PM_W-1:0] cand0 = pm_in[PRED0*PM_W+:PM_W] + bm0;
      wire [PM_W-1:0] cand1 = pm_in[PRED1*PM_W+:PM_W] + bm1;
      wire [PM_W-1:0] diff = cand0 - cand1;
      assign decision[n] = diff[PM_W-1];
      assign pm_next[n*PM_W+:PM_W] = diff[PM_W-1] ? cand1 : cand0;
    end
  endgenerate

  always @(posedge clk) begin
    if (bm_valid_q) begin
      pm_q <= pm_next;
    end
  end

  // survivor write one clock later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      save_q      <= 1'b0;
      end_q       <= 1'b0;
    end else begin
      dec_valid_q <= bm_valid_q;
      save_q      <= bm_valid_q && bm_save_q;
      end_q       <= bm_valid_q && bm_last_q;
    end
  end
  always @(posedge clk) begin
    if (bm_valid_q) begin
      dec_q       <= decision;
      dec_odd_q   <= bm_step_q[0];
      dec_addr_q  <= (bm_bank_q ? BANK_ROWS : 9'd0) + {1'b0, bm_step_q[8:1]};
      save_ch_q   <= bm_ch_q;
      save_idx_q  <= bm_idx_q;
      end_final_q <= bm_final_q;
      end_idx_q   <= bm_idx_q;
    end
  end
  assign sv_we_even_o = dec_valid_q && !dec_odd_q;
  assign sv_we_odd_o = dec_valid_q && dec_odd_q;
  assign sv_addr_o = dec_addr_q;
  assign sv_data_o = dec_q;
  assign ac_saved_o = save_q;
  assign ac_saved_idx_o = save_idx_q;

  // find the best state in three clocks, two compare levels each
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_best1
      localparam [3:0] GROUP = g;
      rb_dec_best4 #(
          .PM_W(PM_W),
          .ST_W(6)
      ) u_best (
          .bs_pm_i   (pm_q[g*4*PM_W+:4*PM_W]),
          .bs_state_i({GROUP, 2'd3, GROUP, 2'd2, GROUP, 2'd1, GROUP, 2'd0}),
          .bs_pm_o   (best1_pm[g*PM_W+:PM_W]),
          .bs_state_o(best1_st[g*6+:6])
      );
    end
    for (g = 0; g < 4; g = g + 1) begin : g_best2
      rb_dec_best4 #(
          .PM_W(PM_W),
          .ST_W(6)
      ) u_best (
          .bs_pm_i   (best1_pm_q[g*4*PM_W+:4*PM_W]),
          .bs_state_i(best1_st_q[g*4*6+:4*6]),
          .bs_pm_o   (best2_pm[g*PM_W+:PM_W]),
          .bs_state_o(best2_st[g*6+:6])
      );
    end
  endgenerate

  rb_dec_best4 #(
      .PM_W(PM_W),
      .ST_W(6)
  ) u_best3 (
      .bs_pm_i   (best2_pm_q),
      .bs_state_i(best2_st_q),
      .bs_pm_o   (best3_pm),
      .bs_state_o(best3_st)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best1_valid_q <= 1'b0;
      best2_valid_q <= 1'b0;
      best3_valid_q <= 1'b0;
    end else begin
      best1_valid_q <= end_q;
      best2_valid_q <= best1_valid_q;
      best3_valid_q <= best2_valid_q;
    end
  end
  always @(posedge clk) begin
    if (end_q) begin
      best1_final_q <= end_final_q;
      best1_idx_q   <= end_idx_q;
      best1_pm_q    <= best1_pm;
      best1_st_q    <= best1_st;
    end
    if (best1_valid_q) begin
      best2_final_q <= best1_final_q;
      best2_idx_q   <= best1_idx_q;
      best2_pm_q    <= best2_pm;
      best2_st_q    <= best2_st;
    end
    if (best2_valid_q) begin
      best3_idx_q <= best2_idx_q;
      best3_st_q  <= best2_final_q ? 6'd0 : best3_st;
    end
  end

  assign ac_done_o = best3_valid_q;
  assign ac_done_idx_o = best3_idx_q;
  assign ac_best_o = best3_st_q;

endmodule
