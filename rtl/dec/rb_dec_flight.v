// Decoder items in flight
module rb_dec_flight #(
    parameter IDX_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [     63:0] rg_ch_enable_i,
    // issue from the scheduler
    input  wire             sc_issue_i,
    input  wire             sc_marker_i,
    input  wire [      5:0] sc_ch_i,
    input  wire [      3:0] sc_tag_i,
    input  wire [      2:0] sc_k_i,
    input  wire             sc_final_i,
    input  wire [     10:0] sc_start_i,
    input  wire [     10:0] sc_resume_i,
    input  wire             sc_nofree_i,
    output wire             sc_chunk_ready_o,
    output wire             sc_marker_ready_o,
    // item at the soft-word reader
    input  wire             fe_active_i,
    input  wire             fe_done_i,
    input  wire             pf_busy_i,
    output wire             fe_start_o,
    output wire             fe_marker_o,
    output wire [      5:0] fe_ch_o,
    output wire [      7:0] fe_word_o,
    output wire             fe_final_o,
    output wire             fe_kill_o,
    output wire             fe_free_en_o,
    output wire [     10:0] fe_free_ptr_o,
    output wire             pf_req_o,
    output wire             pf_first_o,
    output wire [IDX_W-1:0] pf_idx_o,
    // item at the ACS
    input  wire             ac_take_i,
    input  wire             ac_bank_i,
    input  wire             ac_saved_i,
    input  wire [IDX_W-1:0] ac_saved_idx_i,
    input  wire             ac_done_i,
    input  wire [IDX_W-1:0] ac_done_idx_i,
    input  wire [      5:0] ac_best_i,
    output wire             ac_valid_o,
    output wire             ac_final_o,
    output wire [      5:0] ac_ch_o,
    output wire [IDX_W-1:0] ac_idx_o,
    output wire [      1:0] ac_bank_free_o,
    // item at the traceback
    input  wire             tb_busy_i,
    input  wire             tb_full_i,
    input  wire             tb_release_i,
    input  wire             tb_release_bank_i,
    output wire             tb_start_o,
    output wire             tb_final_o,
    output wire             tb_bank_o,
    output wire [      5:0] tb_best_o,
    // oldest item, at the output
    input  wire             ot_retire_i,
    input  wire             ot_release_i,
    input  wire             ot_release_bank_i,
    output wire             ot_valid_o,
    output wire             ot_marker_o,
    output wire             ot_killed_o,
    output wire             ot_final_o,
    output wire [      5:0] ot_ch_o,
    output wire [      3:0] ot_tag_o,
    output wire [      2:0] ot_k_o,
    // channels with work in the decoder
    input  wire [     63:0] sc_busy_i,
    input  wire [     63:0] ot_busy_i,
    output wire [     63:0] dc_busy_o
);

  `include "rb_defs.vh"

  localparam ITEMS = 1 << IDX_W;
  localparam [RB_BUF_PTR_W-1:0] FREE_FULL = RB_CHUNK;
  localparam [RB_BUF_PTR_W-1:0] FREE_FINAL = RB_CHUNK + RB_TAIL + 2;

  // items in flight, oldest at the head
  reg     [       ITEMS-1:0] it_marker_q;
  reg     [       ITEMS-1:0] it_final_q;
  reg     [       ITEMS-1:0] it_nofree_q;
  reg     [       ITEMS-1:0] it_killed_q;
  reg     [       ITEMS-1:0] it_done_q;
  reg     [       ITEMS-1:0] it_saved_q;
  reg     [     RB_CH_W-1:0] it_ch_q     [0:ITEMS-1];
  reg     [    RB_TAG_W-1:0] it_tag_q    [0:ITEMS-1];
  reg     [RB_MSG_IDX_W-1:0] it_k_q      [0:ITEMS-1];
  reg     [RB_BUF_PTR_W-1:0] it_base_q   [0:ITEMS-1];
  reg     [RB_BUF_PTR_W-1:0] it_resume_q [0:ITEMS-1];
  reg     [             5:0] it_best_q   [0:ITEMS-1];
  reg     [         IDX_W:0] head_q;
  reg     [         IDX_W:0] trace_ptr_q;
  reg     [         IDX_W:0] acs_ptr_q;
  reg     [         IDX_W:0] fetch_ptr_q;
  reg     [         IDX_W:0] tail_q;
  wire    [         IDX_W:0] count;
  wire    [         IDX_W:0] fetch_age;
  wire    [         IDX_W:0] fetch_lead;
  wire    [       IDX_W-1:0] head_idx;
  wire    [       IDX_W-1:0] trace_idx;
  wire    [       IDX_W-1:0] acs_idx;
  wire    [       IDX_W-1:0] fetch_idx;
  wire    [       IDX_W-1:0] tail_idx;
  reg     [       ITEMS-1:0] it_valid;
  reg     [       ITEMS-1:0] it_older;
  reg     [   RB_NUM_CH-1:0] it_busy;

  // stage controls
  wire                       fe_item;
  wire                       fe_hazard;
  wire    [       ITEMS-1:0] hazard;
  wire                       acs_skip;
  wire                       trace_skip;
  reg     [             1:0] sv_busy_q;
  reg     [             1:0] hd_busy_q;
  reg                        tb_bank_q;
  integer                    e;
  genvar h;

  // issue a chunk only when the reader has nothing waiting, so the scheduler decides late
  assign count = tail_q - head_q;
  assign sc_marker_ready_o = (count != ITEMS);
  assign sc_chunk_ready_o = (count != ITEMS) && (fetch_ptr_q == tail_q);

  assign head_idx = head_q[IDX_W-1:0];
  assign trace_idx = trace_ptr_q[IDX_W-1:0];
  assign acs_idx = acs_ptr_q[IDX_W-1:0];
  assign fetch_idx = fetch_ptr_q[IDX_W-1:0];
  assign tail_idx = tail_q[IDX_W-1:0];
  assign fetch_age = fetch_ptr_q - head_q;

  // record issued items
  always @(posedge clk) begin
    if (sc_issue_i) begin
      it_ch_q[tail_idx]     <= sc_ch_i;
      it_tag_q[tail_idx]    <= sc_tag_i;
      it_k_q[tail_idx]      <= sc_k_i;
      it_base_q[tail_idx]   <= sc_start_i + {sc_k_i, 8'd0};
      it_resume_q[tail_idx] <= sc_resume_i;
    end
    if (ac_done_i) begin
      it_best_q[ac_done_idx_i] <= ac_best_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      it_marker_q <= {ITEMS{1'b0}};
      it_final_q  <= {ITEMS{1'b0}};
      it_nofree_q <= {ITEMS{1'b0}};
      it_killed_q <= {ITEMS{1'b0}};
      it_done_q   <= {ITEMS{1'b0}};
      it_saved_q  <= {ITEMS{1'b0}};
    end else begin
      for (e = 0; e < ITEMS; e = e + 1) begin
        if (!rg_ch_enable_i[it_ch_q[e]]) begin
          it_killed_q[e] <= 1'b1;
        end
      end
      if (sc_issue_i) begin
        it_marker_q[tail_idx] <= sc_marker_i;
        it_final_q[tail_idx]  <= sc_final_i;
        it_nofree_q[tail_idx] <= sc_nofree_i;
        it_killed_q[tail_idx] <= !rg_ch_enable_i[sc_ch_i];
        it_done_q[tail_idx]   <= 1'b0;
        it_saved_q[tail_idx]  <= 1'b0;
      end
      if (ac_done_i) begin
        it_done_q[ac_done_idx_i] <= 1'b1;
      end
      if (ac_saved_i) begin
        it_saved_q[ac_saved_idx_i] <= 1'b1;
      end
    end
  end

  // stage pointers: each stage passes an abort item in one clock, once the stage ahead has
  // passed it. The ACS can be one item ahead of the reader, on the chunk being read.
  assign fetch_lead = fetch_ptr_q - acs_ptr_q;
  assign acs_skip   = (fetch_lead != 0) && !fetch_lead[IDX_W] && it_marker_q[acs_idx];
  assign trace_skip = (trace_ptr_q != acs_ptr_q) && it_marker_q[trace_idx];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= {(IDX_W + 1) {1'b0}};
      trace_ptr_q <= {(IDX_W + 1) {1'b0}};
      acs_ptr_q   <= {(IDX_W + 1) {1'b0}};
      fetch_ptr_q <= {(IDX_W + 1) {1'b0}};
      tail_q      <= {(IDX_W + 1) {1'b0}};
    end else begin
      if (sc_issue_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (fe_done_i) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      if (ac_take_i || acs_skip) begin
        acs_ptr_q <= acs_ptr_q + 1'b1;
      end
      if (tb_start_o || trace_skip) begin
        trace_ptr_q <= trace_ptr_q + 1'b1;
      end
      if (ot_retire_i) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // items in flight per channel, and items older than the one being read
  always @(*) begin
    it_busy = {RB_NUM_CH{1'b0}};
    for (e = 0; e < ITEMS; e = e + 1) begin
      it_valid[e] = ((e[IDX_W-1:0] - head_idx) < count[IDX_W-1:0]) || (count == ITEMS);
      it_older[e] = it_valid[e] && ({1'b0, e[IDX_W-1:0] - head_idx} < fetch_age);
      if (it_valid[e]) begin
        it_busy[it_ch_q[e]] = 1'b1;
      end
    end
  end

  // read a chunk once no older chunk of its channel still has metrics to save
  assign fe_item = (fetch_ptr_q != tail_q) && !fe_active_i;
  generate
    for (h = 0; h < ITEMS; h = h + 1) begin : g_hazard
      assign hazard[h] = it_older[h] && !it_marker_q[h] && !it_final_q[h] && !it_saved_q[h] &&
                         (it_ch_q[h] == it_ch_q[fetch_idx]);
    end
    assign fe_hazard = |hazard;
  endgenerate
  assign fe_start_o = fe_item && (it_marker_q[fetch_idx] || (!pf_busy_i && !fe_hazard));
  assign pf_req_o = fe_start_o && !it_marker_q[fetch_idx];
  assign pf_first_o = (it_k_q[fetch_idx] == {RB_MSG_IDX_W{1'b0}});
  assign pf_idx_o = fetch_idx;
  assign fe_free_ptr_o = it_marker_q[fetch_idx] ? it_resume_q[fetch_idx] :
                         it_base_q[fetch_idx] + (it_final_q[fetch_idx] ? FREE_FINAL : FREE_FULL);
  assign fe_free_en_o = !it_killed_q[fetch_idx] &&
                        !(it_marker_q[fetch_idx] && it_nofree_q[fetch_idx]);
  assign fe_marker_o = it_marker_q[fetch_idx];
  assign fe_ch_o = it_ch_q[fetch_idx];
  assign fe_word_o = it_base_q[fetch_idx][RB_BUF_ADDR_W-1:2];
  assign fe_final_o = it_final_q[fetch_idx];
  assign fe_kill_o = it_killed_q[fetch_idx];

  // the ACS holds off a bank until its traceback and output have released it
  assign ac_bank_free_o = ~(sv_busy_q | hd_busy_q);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_busy_q <= 2'b00;
      hd_busy_q <= 2'b00;
    end else begin
      if (ac_take_i) begin
        sv_busy_q[ac_bank_i] <= 1'b1;
        hd_busy_q[ac_bank_i] <= 1'b1;
      end
      if (tb_release_i) begin
        sv_busy_q[tb_release_bank_i] <= 1'b0;
      end
      if (ot_release_i) begin
        hd_busy_q[ot_release_bank_i] <= 1'b0;
      end
    end
  end

  assign ac_valid_o = (acs_ptr_q != tail_q) && !it_marker_q[acs_idx];
  assign ac_final_o = it_final_q[acs_idx];
  assign ac_ch_o = it_ch_q[acs_idx];
  assign ac_idx_o = acs_idx;

  // trace chunks in order, alternating banks
  assign tb_start_o = (trace_ptr_q != acs_ptr_q) && !it_marker_q[trace_idx] &&
                      it_done_q[trace_idx] && !tb_busy_i && !tb_full_i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_bank_q <= 1'b0;
    end else if (tb_start_o) begin
      tb_bank_q <= !tb_bank_q;
    end
  end
  assign tb_final_o = it_final_q[trace_idx];
  assign tb_bank_o = tb_bank_q;
  assign tb_best_o = it_best_q[trace_idx];

  // emit messages and abort markers in issue order
  assign ot_valid_o = (head_q != trace_ptr_q);
  assign ot_marker_o = it_marker_q[head_idx];
  assign ot_killed_o = it_killed_q[head_idx];
  assign ot_final_o = it_final_q[head_idx];
  assign ot_ch_o = it_ch_q[head_idx];
  assign ot_tag_o = it_tag_q[head_idx];
  assign ot_k_o = it_k_q[head_idx];

  assign dc_busy_o = sc_busy_i | it_busy | ot_busy_i;

endmodule
