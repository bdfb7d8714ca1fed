// Header results and events
module rb_hdr_post (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] rg_ch_enable_i,
    input  wire [ 63:0] rg_ch_epoch_i,
    input  wire [  7:0] rg_hdr_thr_i,
    input  wire [ 19:0] rg_punct23_i,
    input  wire [ 19:0] rg_punct34_i,
    input  wire         ps_launch_i,
    input  wire         ps_record_i,
    input  wire [  4:0] ps_ch_i,
    input  wire [  1:0] ps_epoch_i,
    input  wire [383:0] ps_values_i,
    input  wire [ 27:0] ps_energy_i,
    input  wire [ 31:0] ps_m2_i,
    input  wire [ 47:0] ps_m4_i,
    input  wire [  7:0] ps_count_i,
    input  wire         ps_wait_i,
    input  wire [  3:0] ps_tag_i,
    input  wire [  8:0] ps_wptr_i,
    input  wire         ps_read_i,
    input  wire [  4:0] ps_read_ch_i,
    input  wire         ps_ev_overflow_i,
    input  wire         ps_ev_lock_loss_i,
    input  wire         ps_ev_live_i,
    input  wire [  4:0] ps_ev_ch_i,
    input  wire [  1:0] ps_ev_epoch_i,
    output wire         ps_result_o,
    output wire [  4:0] ps_result_ch_o,
    output wire         ps_result_ok_o,
    output wire         ps_result_done_o,
    output wire         ps_res_ok_o,
    output wire [  1:0] ps_res_rate_o,
    output wire [  2:0] ps_res_count_o,
    output wire         ps_res_spare_o,
    output wire [  3:0] ps_res_tag_o,
    output wire [  7:0] ps_res_mant_o,
    output wire [  5:0] ps_res_shift_o,
    output wire [ 12:0] ps_res_len_o,
    output wire [ 15:0] ps_snr_o,
    output wire         ps_arm_valid_o,
    output wire [  4:0] ps_arm_ch_o,
    output wire         ps_arm_abort_o,
    output wire [ 12:0] ps_arm_len_o,
    output wire         ps_bd_valid_o,
    output wire [  3:0] ps_bd_tag_o,
    output wire [ 10:0] ps_bd_start_o,
    output wire [  2:0] ps_bd_count_o,
    output wire         ps_st_valid_o,
    output wire [  4:0] ps_st_ch_o,
    output wire [  3:0] ps_st_id_o,
    output wire         ps_hdr_err_o,
    output wire         ps_overflow_o
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  localparam MANT_W = 8;
  localparam SHIFT_W = 6;
  localparam RES_W = 1 + 2 + RB_MSG_IDX_W + 1 + RB_TAG_W + MANT_W + SHIFT_W + RB_POS_W;
  localparam ITEM_TAG_W = RB_LCH_W + RB_EPOCH_W;
  localparam RESULT_LATENCY = 19;
  localparam EVENT_STAGE = RESULT_LATENCY + 1;

  // header decoder, SNR and payload length, shared by the lane
  wire                    res_valid;
  wire                    res_record;
  wire [  ITEM_TAG_W-1:0] res_tag;
  wire [             1:0] result_rate;
  wire [RB_MSG_IDX_W-1:0] result_count;
  wire                    result_spare;
  wire                    result_pass;
  wire [    RB_SNR_W-1:0] snr_value;
  wire [      MANT_W-1:0] snr_mant;
  wire [     SHIFT_W-1:0] snr_shift;
  wire [    RB_POS_W-1:0] payload_len;

  rb_hdr_res #(
      .TAG_W(ITEM_TAG_W)
  ) u_res (
      .clk         (clk),
      .rst_n       (rst_n),
      .rs_valid_i  (ps_launch_i),
      .rs_record_i (ps_record_i),
      .rs_tag_i    ({ps_ch_i, ps_epoch_i}),
      .rs_values_i (ps_values_i),
      .rs_energy_i (ps_energy_i),
      .rs_m2_i     (ps_m2_i),
      .rs_m4_i     (ps_m4_i),
      .rs_count_i  (ps_count_i),
      .rs_thr_i    (rg_hdr_thr_i),
      .rs_punct23_i(rg_punct23_i),
      .rs_punct34_i(rg_punct34_i),
      .rs_valid_o  (res_valid),
      .rs_record_o (res_record),
      .rs_tag_o    (res_tag),
      .rs_rate_o   (result_rate),
      .rs_count_o  (result_count),
      .rs_spare_o  (result_spare),
      .rs_pass_o   (result_pass),
      .rs_snr_o    (snr_value),
      .rs_mant_o   (snr_mant),
      .rs_shift_o  (snr_shift),
      .rs_len_o    (payload_len)
  );

  // result stage
  wire [RB_LCH_W-1:0] result_ch = res_tag[ITEM_TAG_W-1:RB_EPOCH_W];
  wire [RB_EPOCH_W-1:0] result_epoch = res_tag[RB_EPOCH_W-1:0];

  // Commit a result only if its channel has not been started again since the launch. The epoch
  // has two bits, so after four disables the epoch test alone would pass it.
  wire result_live = rg_ch_enable_i[result_ch] &&
      (rg_ch_epoch_i[result_ch*RB_EPOCH_W+:RB_EPOCH_W] == result_epoch) && ps_wait_i;

  wire result_done = res_valid || res_record;
  wire result_commit = res_valid && result_live;
  wire record_commit = res_record && result_live;
  wire result_ok = result_pass && (result_rate != RB_RATE_RSVD);

  // result and SNR RAMs

  reg res_we;
  reg [RB_LCH_W-1:0] res_waddr;
  reg [RES_W-1:0] res_wdata;
  wire [RES_W-1:0] res_rdata;
  reg snr_we;
  reg [RB_LCH_W-1:0] snr_waddr;
  reg [RB_SNR_W-1:0] snr_wdata;

  // The result is written at most EVENT_STAGE + 1 clocks after the last header
  // symbol, before the first payload symbol can read it.
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(RES_W),
      .MACRO(1)
  ) u_res_ram (
      .clk        (clk),
      .ram_re_i   (ps_read_i),
      .ram_raddr_i(ps_read_ch_i),
      .ram_rdata_o(res_rdata),
      .ram_we_i   (res_we),
      .ram_waddr_i(res_waddr),
      .ram_wdata_i(res_wdata)
  );

  // The record's SNR is written at most EVENT_STAGE + 1 clocks after the last
  // symbol of its set, before the channel's next symbol can read it.
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(RB_SNR_W)
  ) u_snr_ram (
      .clk        (clk),
      .ram_re_i   (ps_read_i),
      .ram_raddr_i(ps_read_ch_i),
      .ram_rdata_o(ps_snr_o),
      .ram_we_i   (snr_we),
      .ram_waddr_i(snr_waddr),
      .ram_wdata_i(snr_wdata)
  );

  assign {ps_res_ok_o, ps_res_rate_o, ps_res_count_o, ps_res_spare_o, ps_res_tag_o, ps_res_mant_o,
          ps_res_shift_o, ps_res_len_o} = res_rdata;

  // write the result for the first payload symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_we <= 1'b0;
    end else begin
      res_we <= result_commit;
    end
  end

  always @(posedge clk) begin
    res_waddr <= result_ch;
    res_wdata <= {
      result_ok, result_rate, result_count, result_spare, ps_tag_i, snr_mant, snr_shift, payload_len
    };
  end

  // write the record's SNR for the burst information
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_we <= 1'b0;
    end else begin
      snr_we <= record_commit;
    end
  end

  always @(posedge clk) begin
    snr_waddr <= result_ch;
    snr_wdata <= snr_value;
  end

  // events: detector arm and statistics

  // Payload events wait until the stage of the header results, so that one item
  // gives at most one event in a clock and the two sources never meet.
  localparam EVENT_W = 1 + 1 + RB_LCH_W + RB_EPOCH_W;

  reg [EVENT_W-1:0] event_pipe[3:EVENT_STAGE];
  reg [EVENT_STAGE:3] event_valid_pipe;
  integer e;
  integer k;

  // Drop an event whose channel is disabled in any clock on the way, because after four
  // disables the two-bit epoch alone would pass it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_pipe <= {(EVENT_STAGE - 2) {1'b0}};
    end else begin
      event_valid_pipe[3] <= (ps_ev_overflow_i || ps_ev_lock_loss_i) && ps_ev_live_i;
      for (e = 4; e <= EVENT_STAGE; e = e + 1) begin
        event_valid_pipe[e] <= event_valid_pipe[e-1] &&
            rg_ch_enable_i[event_pipe[e-1][RB_EPOCH_W+:RB_LCH_W]];
      end
    end
  end

  always @(posedge clk) begin
    event_pipe[3] <= {ps_ev_overflow_i, ps_ev_lock_loss_i, ps_ev_ch_i, ps_ev_epoch_i};
    for (k = 4; k <= EVENT_STAGE; k = k + 1) begin
      event_pipe[k] <= event_pipe[k-1];
    end
  end

  wire event_overflow = event_pipe[EVENT_STAGE][EVENT_W-1];
  wire [RB_LCH_W-1:0] event_ch = event_pipe[EVENT_STAGE][RB_EPOCH_W+:RB_LCH_W];
  wire [RB_EPOCH_W-1:0] event_epoch = event_pipe[EVENT_STAGE][RB_EPOCH_W-1:0];
  wire event_live = event_valid_pipe[EVENT_STAGE] && rg_ch_enable_i[event_ch] &&
      (rg_ch_epoch_i[event_ch*RB_EPOCH_W+:RB_EPOCH_W] == event_epoch);
  wire unused_event = &{1'b0, event_pipe[EVENT_STAGE][EVENT_W-2]};
  reg arm_valid_q;
  reg [RB_LCH_W-1:0] arm_ch_q;
  reg arm_abort_q;
  reg [RB_POS_W-1:0] arm_len_q;
  reg bd_valid_q;
  reg [RB_TAG_W-1:0] bd_tag_q;
  reg [RB_BUF_PTR_W-1:0] bd_start_q;
  reg [RB_MSG_IDX_W-1:0] bd_count_q;
  reg st_valid_q;
  reg [RB_LCH_W-1:0] st_ch_q;
  reg [RB_ST_ID_W-1:0] st_id_q;
  reg hdr_err_q;
  reg overflow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_q <= 1'b0;
      bd_valid_q  <= 1'b0;
      st_valid_q  <= 1'b0;
      hdr_err_q   <= 1'b0;
      overflow_q  <= 1'b0;
    end else begin
      arm_valid_q <= result_commit || (event_live && event_overflow);
      bd_valid_q  <= result_commit && result_ok;
      st_valid_q  <= (result_commit && !result_ok) || event_live;
      hdr_err_q   <= result_commit && !result_ok;
      overflow_q  <= event_live && event_overflow;
    end
  end

  always @(posedge clk) begin
    arm_ch_q    <= result_commit ? result_ch : event_ch;
    arm_abort_q <= !(result_commit && result_ok);
    arm_len_q   <= (result_commit && result_ok) ? payload_len : {RB_POS_W{1'b0}};
    bd_tag_q    <= ps_tag_i;
    bd_start_q  <= {ps_wptr_i, 2'b00};
    bd_count_q  <= result_count;
    st_ch_q     <= result_commit ? result_ch : event_ch;
    if (result_commit) begin
      st_id_q <= result_pass ? RB_ST_RESERVED : RB_ST_NO_HEADER;
    end else begin
      st_id_q <= event_overflow ? RB_ST_OVERFLOW : RB_ST_LOCK_LOSS;
    end
  end

  assign ps_result_o      = result_commit;
  assign ps_result_ch_o   = result_ch;
  assign ps_result_ok_o   = result_ok;
  assign ps_result_done_o = result_done;
  assign ps_arm_valid_o   = arm_valid_q;
  assign ps_arm_ch_o      = arm_ch_q;
  assign ps_arm_abort_o   = arm_abort_q;
  assign ps_arm_len_o     = arm_len_q;
  assign ps_bd_valid_o    = bd_valid_q;
  assign ps_bd_tag_o      = bd_tag_q;
  assign ps_bd_start_o    = bd_start_q;
  assign ps_bd_count_o    = bd_count_q;
  assign ps_st_valid_o    = st_valid_q;
  assign ps_st_ch_o       = st_ch_q;
  assign ps_st_id_o       = st_id_q;
  assign ps_hdr_err_o     = hdr_err_q;
  assign ps_overflow_o    = overflow_q;

endmodule
