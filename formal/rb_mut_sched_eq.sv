// Scheduler mutant equivalence miter
module rb_mut_sched_eq (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] enable,
    input wire [3:0] start,
    input wire [1:0] bd_valid,
    input wire [1:0] bd_ch,
    input wire [3:0] bd_tag,
    input wire [1:0] bd_start,
    input wire [3:0] bd_count,
    input wire [1:0] tk_valid,
    input wire [1:0] tk_ch,
    input wire [3:0] tk_tag,
    input wire [1:0] tk_final,
    input wire [1:0] ab_valid,
    input wire [1:0] ab_ch,
    input wire [3:0] ab_tag,
    input wire [1:0] ab_resume,
    input wire       chunk_ready,
    input wire       marker_ready
);

  localparam NCH = 4;
  localparam CH_W = 2;
  localparam TAG_W = 2;
  localparam CNT_W = 2;
  localparam PTR_W = 1;
  localparam PEND_W = 5;
  localparam DEPTH = 16;
  localparam Q_W = 4;
  localparam OUT_W = 3 + CH_W + TAG_W + CNT_W + 2 * PTR_W + 2 + CH_W + NCH + NCH * PEND_W +
      2 * (Q_W + 1) + 2;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;

  rb_dec_sched #(
      .NCH       (NCH),
      .CH_W      (CH_W),
      .LCH_W     (1),
      .TAG_W     (TAG_W),
      .CNT_W     (CNT_W),
      .PTR_W     (PTR_W),
      .FILL_DEPTH(DEPTH),
      .END_DEPTH (DEPTH),
      .PEND_W    (PEND_W)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .sc_enable_i      (enable),
      .sc_start_i       (start),
      .sc_bd_valid_i    (bd_valid),
      .sc_bd_ch_i       (bd_ch),
      .sc_bd_tag_i      (bd_tag),
      .sc_bd_start_i    (bd_start),
      .sc_bd_count_i    (bd_count),
      .sc_tk_valid_i    (tk_valid),
      .sc_tk_ch_i       (tk_ch),
      .sc_tk_tag_i      (tk_tag),
      .sc_tk_final_i    (tk_final),
      .sc_ab_valid_i    (ab_valid),
      .sc_ab_ch_i       (ab_ch),
      .sc_ab_tag_i      (ab_tag),
      .sc_ab_resume_i   (ab_resume),
      .sc_chunk_ready_i (chunk_ready),
      .sc_marker_ready_i(marker_ready),
      .sc_issue_o       (gold_out[0]),
      .sc_marker_o      (gold_out[1]),
      .sc_final_o       (gold_out[2]),
      .sc_ch_o          (gold_out[3+:CH_W]),
      .sc_tag_o         (gold_out[3+CH_W+:TAG_W]),
      .sc_k_o           (gold_out[3+CH_W+TAG_W+:CNT_W]),
      .sc_start_o       (gold_out[3+CH_W+TAG_W+CNT_W+:PTR_W]),
      .sc_resume_o      (gold_out[3+CH_W+TAG_W+CNT_W+PTR_W+:PTR_W]),
      .sc_nofree_o      (gold_out[3+CH_W+TAG_W+CNT_W+2*PTR_W]),
      .sc_tk_pop_o      (gold_out[4+CH_W+TAG_W+CNT_W+2*PTR_W]),
      .sc_tk_pop_ch_o   (gold_out[5+CH_W+TAG_W+CNT_W+2*PTR_W+:CH_W]),
      .sc_busy_o        (gold_out[5+2*CH_W+TAG_W+CNT_W+2*PTR_W+:NCH]),
      .sc_pend_o        (gold_out[5+2*CH_W+TAG_W+CNT_W+2*PTR_W+NCH+:NCH*PEND_W]),
      .sc_end_count_o   (gold_out[OUT_W-2*Q_W-4+:Q_W+1]),
      .sc_fill_count_o  (gold_out[OUT_W-Q_W-3+:Q_W+1]),
      .sc_tk_lost_o     (gold_out[OUT_W-2]),
      .sc_bd_lost_o     (gold_out[OUT_W-1])
  );

  rb_dec_sched_mut #(
      .NCH       (NCH),
      .CH_W      (CH_W),
      .LCH_W     (1),
      .TAG_W     (TAG_W),
      .CNT_W     (CNT_W),
      .PTR_W     (PTR_W),
      .FILL_DEPTH(DEPTH),
      .END_DEPTH (DEPTH),
      .PEND_W    (PEND_W)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .sc_enable_i      (enable),
      .sc_start_i       (start),
      .sc_bd_valid_i    (bd_valid),
      .sc_bd_ch_i       (bd_ch),
      .sc_bd_tag_i      (bd_tag),
      .sc_bd_start_i    (bd_start),
      .sc_bd_count_i    (bd_count),
      .sc_tk_valid_i    (tk_valid),
      .sc_tk_ch_i       (tk_ch),
      .sc_tk_tag_i      (tk_tag),
      .sc_tk_final_i    (tk_final),
      .sc_ab_valid_i    (ab_valid),
      .sc_ab_ch_i       (ab_ch),
      .sc_ab_tag_i      (ab_tag),
      .sc_ab_resume_i   (ab_resume),
      .sc_chunk_ready_i (chunk_ready),
      .sc_marker_ready_i(marker_ready),
      .sc_issue_o       (gate_out[0]),
      .sc_marker_o      (gate_out[1]),
      .sc_final_o       (gate_out[2]),
      .sc_ch_o          (gate_out[3+:CH_W]),
      .sc_tag_o         (gate_out[3+CH_W+:TAG_W]),
      .sc_k_o           (gate_out[3+CH_W+TAG_W+:CNT_W]),
      .sc_start_o       (gate_out[3+CH_W+TAG_W+CNT_W+:PTR_W]),
      .sc_resume_o      (gate_out[3+CH_W+TAG_W+CNT_W+PTR_W+:PTR_W]),
      .sc_nofree_o      (gate_out[3+CH_W+TAG_W+CNT_W+2*PTR_W]),
      .sc_tk_pop_o      (gate_out[4+CH_W+TAG_W+CNT_W+2*PTR_W]),
      .sc_tk_pop_ch_o   (gate_out[5+CH_W+TAG_W+CNT_W+2*PTR_W+:CH_W]),
      .sc_busy_o        (gate_out[5+2*CH_W+TAG_W+CNT_W+2*PTR_W+:NCH]),
      .sc_pend_o        (gate_out[5+2*CH_W+TAG_W+CNT_W+2*PTR_W+NCH+:NCH*PEND_W]),
      .sc_end_count_o   (gate_out[OUT_W-2*Q_W-4+:Q_W+1]),
      .sc_fill_count_o  (gate_out[OUT_W-Q_W-3+:Q_W+1]),
      .sc_tk_lost_o     (gate_out[OUT_W-2]),
      .sc_bd_lost_o     (gate_out[OUT_W-1])
  );

  // start both copies in reset
  reg init_q = 1'b1;
  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // Compare the issue fields while a chunk or marker issues, the popped channel while a ticket
  // leaves, and the rest in every clock after the first.
  localparam ISSUE_W = CH_W + TAG_W + CNT_W + 2 * PTR_W + 1;
  localparam POP_CH_LSB = 5 + CH_W + TAG_W + CNT_W + 2 * PTR_W;
  localparam STATUS_LSB = POP_CH_LSB + CH_W;

  wire issue_equal = gold_out[2+:ISSUE_W+1] == gate_out[2+:ISSUE_W+1];
  wire pop_equal = gold_out[POP_CH_LSB+:CH_W] == gate_out[POP_CH_LSB+:CH_W];
  wire status_equal = gold_out[OUT_W-1:STATUS_LSB] == gate_out[OUT_W-1:STATUS_LSB];
  wire flags_equal = gold_out[1:0] == gate_out[1:0] &&
      gold_out[POP_CH_LSB-1] == gate_out[POP_CH_LSB-1];

  // The ticket queues hold no reset, so both copies start with the same contents.
  reg queues_equal;
  integer e;
  always @(*) begin
    queues_equal = 1'b1;
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (u_gold.u_end_q.mem_q[e] != u_gate.u_end_q.mem_q[e] ||
          u_gold.u_fill_q.mem_q[e] != u_gate.u_fill_q.mem_q[e]) begin
        queues_equal = 1'b0;
      end
    end
  end

  wire queue_state_equal =
      u_gold.u_end_q.wr_ptr_q == u_gate.u_end_q.wr_ptr_q &&
      u_gold.u_end_q.rd_ptr_q == u_gate.u_end_q.rd_ptr_q &&
      u_gold.u_end_q.count_q == u_gate.u_end_q.count_q &&
      u_gold.u_fill_q.wr_ptr_q == u_gate.u_fill_q.wr_ptr_q &&
      u_gold.u_fill_q.rd_ptr_q == u_gate.u_fill_q.rd_ptr_q &&
      u_gold.u_fill_q.count_q == u_gate.u_fill_q.count_q &&
      u_gold.enable_q == u_gate.enable_q &&
      u_gold.fill_age_q == u_gate.fill_age_q &&
      u_gold.end_age_q == u_gate.end_age_q &&
      u_gold.rr_mask_q == u_gate.rr_mask_q;

  // Every descriptor field agrees, except the abort flag of an empty first entry.
  wire [NCH-1:0] channel_equal;
  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_channel
      assign channel_equal[c] =
          u_gold.g_ch[c].valid_q == u_gate.g_ch[c].valid_q &&
          (!u_gold.g_ch[c].valid_q[0] ||
              u_gold.g_ch[c].abort_q[0] == u_gate.g_ch[c].abort_q[0]) &&
          u_gold.g_ch[c].abort_q[1] == u_gate.g_ch[c].abort_q[1] &&
          u_gold.g_ch[c].nofree_q == u_gate.g_ch[c].nofree_q &&
          u_gold.g_ch[c].tag_q[0] == u_gate.g_ch[c].tag_q[0] &&
          u_gold.g_ch[c].tag_q[1] == u_gate.g_ch[c].tag_q[1] &&
          u_gold.g_ch[c].count_q[0] == u_gate.g_ch[c].count_q[0] &&
          u_gold.g_ch[c].count_q[1] == u_gate.g_ch[c].count_q[1] &&
          u_gold.g_ch[c].arrived_q[0] == u_gate.g_ch[c].arrived_q[0] &&
          u_gold.g_ch[c].arrived_q[1] == u_gate.g_ch[c].arrived_q[1] &&
          u_gold.g_ch[c].start_q[0] == u_gate.g_ch[c].start_q[0] &&
          u_gold.g_ch[c].start_q[1] == u_gate.g_ch[c].start_q[1] &&
          u_gold.g_ch[c].resume_q[0] == u_gate.g_ch[c].resume_q[0] &&
          u_gold.g_ch[c].resume_q[1] == u_gate.g_ch[c].resume_q[1] &&
          u_gold.g_ch[c].k_q == u_gate.g_ch[c].k_q &&
          u_gold.g_ch[c].pend_q == u_gate.g_ch[c].pend_q;
    end
  endgenerate

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
      assume (queues_equal);
    end else begin
      assert (queues_equal && queue_state_equal && &channel_equal);
      assert (flags_equal && status_equal);
      assert (!gold_out[0] || issue_equal);
      assert (!gold_out[POP_CH_LSB-1] || pop_equal);
    end
  end

endmodule
