// Decoder pool
module rb_dec (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] rg_ch_enable_i,
    input  wire [63:0] rg_ch_start_i,
    input  wire [ 1:0] ln_bd_valid_i,
    input  wire [ 9:0] ln_bd_ch_i,
    input  wire [ 7:0] ln_bd_tag_i,
    input  wire [21:0] ln_bd_start_i,
    input  wire [ 5:0] ln_bd_count_i,
    input  wire [ 1:0] ln_tk_valid_i,
    input  wire [ 9:0] ln_tk_ch_i,
    input  wire [ 7:0] ln_tk_tag_i,
    input  wire [ 1:0] ln_tk_final_i,
    input  wire [ 1:0] ln_ab_valid_i,
    input  wire [ 9:0] ln_ab_ch_i,
    input  wire [ 7:0] ln_ab_tag_i,
    input  wire [21:0] ln_ab_resume_i,
    output wire [ 1:0] dc_rd_req_o,
    output wire [ 9:0] dc_rd_ch_o,
    output wire [15:0] dc_rd_addr_o,
    input  wire [ 1:0] ln_rd_gnt_i,
    input  wire [ 1:0] ln_rd_valid_i,
    input  wire [63:0] ln_rd_data_i,
    output wire [ 1:0] dc_free_valid_o,
    output wire [ 9:0] dc_free_ch_o,
    output wire [21:0] dc_free_ptr_o,
    output wire        dc_valid_o,
    input  wire        dc_ready_i,
    output wire        dc_first_o,
    output wire        dc_last_o,
    output wire        dc_abort_o,
    output wire [ 5:0] dc_ch_o,
    output wire [ 3:0] dc_tag_o,
    output wire [ 2:0] dc_msg_idx_o,
    output wire [ 7:0] dc_byte_o,
    output wire [15:0] dc_hard_o,
    output wire [15:0] dc_kept_o,
    output wire [ 5:0] dc_prev_o,
    output wire        dc_st_valid_o,
    output wire [ 5:0] dc_st_ch_o,
    output wire [ 3:0] dc_st_id_o,
    output wire [15:0] dc_st_inc_o,
    output wire [63:0] dc_busy_o
);

  `include "rb_defs.vh"

  localparam IDX_W = 3;
  localparam ITEMS = 8;
  localparam PEND_W = 9;
  localparam [RB_BUF_PTR_W-1:0] FREE_FULL = RB_CHUNK;
  localparam [RB_BUF_PTR_W-1:0] FREE_FINAL = RB_CHUNK + RB_TAIL + 2;

  // scheduler issue
  wire                           sc_issue;
  wire                           sc_marker;
  wire    [         RB_CH_W-1:0] sc_ch;
  wire    [        RB_TAG_W-1:0] sc_tag;
  wire    [    RB_MSG_IDX_W-1:0] sc_k;
  wire                           sc_final;
  wire    [    RB_BUF_PTR_W-1:0] sc_start;
  wire    [    RB_BUF_PTR_W-1:0] sc_resume;
  wire                           sc_nofree;
  wire    [       RB_NUM_CH-1:0] sc_busy;
  // Status read only by the bound checker and the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           sc_tk_pop;
  wire    [         RB_CH_W-1:0] sc_tk_pop_ch;
  wire    [RB_NUM_CH*PEND_W-1:0] sc_pend;
  wire    [                 7:0] sc_end_count;
  wire    [                 8:0] sc_fill_count;
  wire                           sc_tk_lost;
  wire                           sc_bd_lost;
  wire                           ac_wait_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           sc_chunk_ready;
  wire                           sc_marker_ready;

  // items in flight, oldest at the head
  reg     [           ITEMS-1:0] it_marker_q;
  reg     [           ITEMS-1:0] it_final_q;
  reg     [           ITEMS-1:0] it_nofree_q;
  reg     [           ITEMS-1:0] it_killed_q;
  reg     [           ITEMS-1:0] it_done_q;
  reg     [           ITEMS-1:0] it_saved_q;
  reg     [         RB_CH_W-1:0] it_ch_q         [0:ITEMS-1];
  reg     [        RB_TAG_W-1:0] it_tag_q        [0:ITEMS-1];
  reg     [    RB_MSG_IDX_W-1:0] it_k_q          [0:ITEMS-1];
  reg     [    RB_BUF_PTR_W-1:0] it_base_q       [0:ITEMS-1];
  reg     [    RB_BUF_PTR_W-1:0] it_resume_q     [0:ITEMS-1];
  reg     [                 5:0] it_best_q       [0:ITEMS-1];
  reg     [             IDX_W:0] head_q;
  reg     [             IDX_W:0] trace_ptr_q;
  reg     [             IDX_W:0] acs_ptr_q;
  reg     [             IDX_W:0] fetch_ptr_q;
  reg     [             IDX_W:0] tail_q;
  wire    [             IDX_W:0] count;
  wire    [             IDX_W:0] fetch_age;
  wire    [           IDX_W-1:0] head_idx;
  wire    [           IDX_W-1:0] trace_idx;
  wire    [           IDX_W-1:0] acs_idx;
  wire    [           IDX_W-1:0] fetch_idx;
  wire    [           IDX_W-1:0] tail_idx;
  reg     [           ITEMS-1:0] it_valid;
  reg     [           ITEMS-1:0] it_older;
  reg     [       RB_NUM_CH-1:0] it_busy;

  // fetch stage
  wire                           fe_item;
  wire                           fe_hazard;
  wire                           fe_start;
  wire                           fe_active;
  wire                           fe_done;
  wire    [    RB_BUF_PTR_W-1:0] fe_free_ptr;
  wire                           fe_free_en;
  wire                           pf_req;
  wire                           pf_first;
  wire                           pf_busy;
  wire                           sw_valid;
  wire    [                31:0] sw_data;
  wire                           sw_pop;

  // ACS stage
  wire                           ac_valid;
  wire                           ac_take;
  wire                           ac_bank;
  wire    [                 1:0] bank_free;
  reg     [                 1:0] sv_busy_q;
  reg     [                 1:0] hd_busy_q;
  wire                           sv_we_even;
  wire                           sv_we_odd;
  wire    [                 8:0] sv_addr;
  wire    [                63:0] sv_data;
  wire                           hd_we;
  wire    [                 5:0] hd_addr;
  wire    [                31:0] hd_data;
  wire                           ac_saved;
  wire    [           IDX_W-1:0] ac_saved_idx;
  wire                           ac_done;
  wire    [           IDX_W-1:0] ac_done_idx;
  wire    [                 5:0] ac_best;
  wire                           acs_skip;
  wire    [             IDX_W:0] fetch_lead;

  // traceback stage
  reg                            tb_bank_q;
  wire                           tb_start;
  wire                           tb_busy;
  wire                           tb_release;
  wire                           tb_release_bank;
  wire                           tb_full;
  wire    [               255:0] tb_bits;
  wire                           tb_take;
  wire                           trace_skip;

  // output stage
  wire                           ot_valid;
  wire                           ot_retire;
  wire                           ot_release;
  wire                           ot_release_bank;
  wire    [       RB_NUM_CH-1:0] ot_busy;

  wire    [           ITEMS-1:0] hazard;
  integer                        e;
  genvar h;

  // scheduler
  rb_dec_sched #(
      .NCH       (RB_NUM_CH),
      .CH_W      (RB_CH_W),
      .LCH_W     (RB_LCH_W),
      .TAG_W     (RB_TAG_W),
      .CNT_W     (RB_MSG_IDX_W),
      .PTR_W     (RB_BUF_PTR_W),
      .FILL_DEPTH(256),
      .END_DEPTH (128),
      .PEND_W    (PEND_W)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .sc_enable_i      (rg_ch_enable_i),
      .sc_start_i       (rg_ch_start_i),
      .sc_bd_valid_i    (ln_bd_valid_i),
      .sc_bd_ch_i       (ln_bd_ch_i),
      .sc_bd_tag_i      (ln_bd_tag_i),
      .sc_bd_start_i    (ln_bd_start_i),
      .sc_bd_count_i    (ln_bd_count_i),
      .sc_tk_valid_i    (ln_tk_valid_i),
      .sc_tk_ch_i       (ln_tk_ch_i),
      .sc_tk_tag_i      (ln_tk_tag_i),
      .sc_tk_final_i    (ln_tk_final_i),
      .sc_ab_valid_i    (ln_ab_valid_i),
      .sc_ab_ch_i       (ln_ab_ch_i),
      .sc_ab_tag_i      (ln_ab_tag_i),
      .sc_ab_resume_i   (ln_ab_resume_i),
      .sc_chunk_ready_i (sc_chunk_ready),
      .sc_marker_ready_i(sc_marker_ready),
      .sc_issue_o       (sc_issue),
      .sc_marker_o      (sc_marker),
      .sc_ch_o          (sc_ch),
      .sc_tag_o         (sc_tag),
      .sc_k_o           (sc_k),
      .sc_final_o       (sc_final),
      .sc_start_o       (sc_start),
      .sc_resume_o      (sc_resume),
      .sc_nofree_o      (sc_nofree),
      .sc_tk_pop_o      (sc_tk_pop),
      .sc_tk_pop_ch_o   (sc_tk_pop_ch),
      .sc_busy_o        (sc_busy),
      .sc_pend_o        (sc_pend),
      .sc_end_count_o   (sc_end_count),
      .sc_fill_count_o  (sc_fill_count),
      .sc_tk_lost_o     (sc_tk_lost),
      .sc_bd_lost_o     (sc_bd_lost)
  );

  // issue a chunk only when the reader has nothing waiting, so the scheduler decides late
  assign count = tail_q - head_q;
  assign sc_marker_ready = (count != ITEMS);
  assign sc_chunk_ready = (count != ITEMS) && (fetch_ptr_q == tail_q);

  assign head_idx = head_q[IDX_W-1:0];
  assign trace_idx = trace_ptr_q[IDX_W-1:0];
  assign acs_idx = acs_ptr_q[IDX_W-1:0];
  assign fetch_idx = fetch_ptr_q[IDX_W-1:0];
  assign tail_idx = tail_q[IDX_W-1:0];
  assign fetch_age = fetch_ptr_q - head_q;

  // record issued items
  always @(posedge clk) begin
    if (sc_issue) begin
      it_ch_q[tail_idx]     <= sc_ch;
      it_tag_q[tail_idx]    <= sc_tag;
      it_k_q[tail_idx]      <= sc_k;
      it_base_q[tail_idx]   <= sc_start + {sc_k, 8'd0};
      it_resume_q[tail_idx] <= sc_resume;
    end
    if (ac_done) begin
      it_best_q[ac_done_idx] <= ac_best;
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
      if (sc_issue) begin
        it_marker_q[tail_idx] <= sc_marker;
        it_final_q[tail_idx]  <= sc_final;
        it_nofree_q[tail_idx] <= sc_nofree;
        it_killed_q[tail_idx] <= !rg_ch_enable_i[sc_ch];
        it_done_q[tail_idx]   <= 1'b0;
        it_saved_q[tail_idx]  <= 1'b0;
      end
      if (ac_done) begin
        it_done_q[ac_done_idx] <= 1'b1;
      end
      if (ac_saved) begin
        it_saved_q[ac_saved_idx] <= 1'b1;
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
      if (sc_issue) begin
        tail_q <= tail_q + 1'b1;
      end
      if (fe_done) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      if (ac_take || acs_skip) begin
        acs_ptr_q <= acs_ptr_q + 1'b1;
      end
      if (tb_start || trace_skip) begin
        trace_ptr_q <= trace_ptr_q + 1'b1;
      end
      if (ot_retire) begin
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
  assign fe_item = (fetch_ptr_q != tail_q) && !fe_active;
  generate
    for (h = 0; h < ITEMS; h = h + 1) begin : g_hazard
      assign hazard[h] = it_older[h] && !it_marker_q[h] && !it_final_q[h] && !it_saved_q[h] &&
                         (it_ch_q[h] == it_ch_q[fetch_idx]);
    end
    assign fe_hazard = |hazard;
  endgenerate
  assign fe_start = fe_item && (it_marker_q[fetch_idx] || (!pf_busy && !fe_hazard));
  assign pf_req = fe_start && !it_marker_q[fetch_idx];
  assign pf_first = (it_k_q[fetch_idx] == {RB_MSG_IDX_W{1'b0}});
  assign fe_free_ptr = it_marker_q[fetch_idx] ? it_resume_q[fetch_idx] :
                       it_base_q[fetch_idx] + (it_final_q[fetch_idx] ? FREE_FINAL : FREE_FULL);
  assign fe_free_en = !it_killed_q[fetch_idx] &&
                      !(it_marker_q[fetch_idx] && it_nofree_q[fetch_idx]);

  rb_dec_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (rg_ch_enable_i),
      .fe_start_i     (fe_start),
      .fe_marker_i    (it_marker_q[fetch_idx]),
      .fe_ch_i        (it_ch_q[fetch_idx]),
      .fe_word_i      (it_base_q[fetch_idx][RB_BUF_ADDR_W-1:2]),
      .fe_final_i     (it_final_q[fetch_idx]),
      .fe_kill_i      (it_killed_q[fetch_idx]),
      .fe_free_en_i   (fe_free_en),
      .fe_free_ptr_i  (fe_free_ptr),
      .fe_active_o    (fe_active),
      .fe_done_o      (fe_done),
      .dc_rd_req_o    (dc_rd_req_o),
      .dc_rd_ch_o     (dc_rd_ch_o),
      .dc_rd_addr_o   (dc_rd_addr_o),
      .ln_rd_gnt_i    (ln_rd_gnt_i),
      .ln_rd_valid_i  (ln_rd_valid_i),
      .ln_rd_data_i   (ln_rd_data_i),
      .sw_valid_o     (sw_valid),
      .sw_data_o      (sw_data),
      .sw_pop_i       (sw_pop),
      .dc_free_valid_o(dc_free_valid_o),
      .dc_free_ch_o   (dc_free_ch_o),
      .dc_free_ptr_o  (dc_free_ptr_o)
  );

  // the ACS holds off a bank until its traceback and output have released it
  assign bank_free = ~(sv_busy_q | hd_busy_q);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_busy_q <= 2'b00;
      hd_busy_q <= 2'b00;
    end else begin
      if (ac_take) begin
        sv_busy_q[ac_bank] <= 1'b1;
        hd_busy_q[ac_bank] <= 1'b1;
      end
      if (tb_release) begin
        sv_busy_q[tb_release_bank] <= 1'b0;
      end
      if (ot_release) begin
        hd_busy_q[ot_release_bank] <= 1'b0;
      end
    end
  end

  assign ac_valid = (acs_ptr_q != tail_q) && !it_marker_q[acs_idx];

  // Ten-bit metrics hold the start offset of 256 plus the spread of about 140 between paths.
  rb_dec_acs #(
      .PM_W (10),
      .IDX_W(IDX_W)
  ) u_acs (
      .clk           (clk),
      .rst_n         (rst_n),
      .ac_valid_i    (ac_valid),
      .ac_final_i    (it_final_q[acs_idx]),
      .ac_ch_i       (it_ch_q[acs_idx]),
      .ac_idx_i      (acs_idx),
      .ac_bank_free_i(bank_free),
      .ac_take_o     (ac_take),
      .ac_bank_o     (ac_bank),
      .ac_wait_bank_o(ac_wait_bank),
      .pf_req_i      (pf_req),
      .pf_first_i    (pf_first),
      .pf_ch_i       (it_ch_q[fetch_idx]),
      .pf_idx_i      (fetch_idx),
      .pf_busy_o     (pf_busy),
      .sw_valid_i    (sw_valid),
      .sw_data_i     (sw_data),
      .sw_pop_o      (sw_pop),
      .sv_we_even_o  (sv_we_even),
      .sv_we_odd_o   (sv_we_odd),
      .sv_addr_o     (sv_addr),
      .sv_data_o     (sv_data),
      .hd_we_o       (hd_we),
      .hd_addr_o     (hd_addr),
      .hd_data_o     (hd_data),
      .ac_saved_o    (ac_saved),
      .ac_saved_idx_o(ac_saved_idx),
      .ac_done_o     (ac_done),
      .ac_done_idx_o (ac_done_idx),
      .ac_best_o     (ac_best)
  );

  // trace chunks in order, alternating banks
  assign tb_start = (trace_ptr_q != acs_ptr_q) && !it_marker_q[trace_idx] &&
                    it_done_q[trace_idx] && !tb_busy && !tb_full;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_bank_q <= 1'b0;
    end else if (tb_start) begin
      tb_bank_q <= !tb_bank_q;
    end
  end

  rb_dec_trace u_trace (
      .clk              (clk),
      .rst_n            (rst_n),
      .sv_we_even_i     (sv_we_even),
      .sv_we_odd_i      (sv_we_odd),
      .sv_addr_i        (sv_addr),
      .sv_data_i        (sv_data),
      .tb_start_i       (tb_start),
      .tb_final_i       (it_final_q[trace_idx]),
      .tb_bank_i        (tb_bank_q),
      .tb_best_i        (it_best_q[trace_idx]),
      .tb_busy_o        (tb_busy),
      .tb_release_o     (tb_release),
      .tb_release_bank_o(tb_release_bank),
      .tb_full_o        (tb_full),
      .tb_bits_o        (tb_bits),
      .tb_take_i        (tb_take)
  );

  // emit messages and abort markers in issue order
  assign ot_valid = (head_q != trace_ptr_q);

  rb_dec_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .rg_ch_enable_i   (rg_ch_enable_i),
      .hd_we_i          (hd_we),
      .hd_addr_i        (hd_addr),
      .hd_data_i        (hd_data),
      .ot_valid_i       (ot_valid),
      .ot_marker_i      (it_marker_q[head_idx]),
      .ot_killed_i      (it_killed_q[head_idx]),
      .ot_final_i       (it_final_q[head_idx]),
      .ot_ch_i          (it_ch_q[head_idx]),
      .ot_tag_i         (it_tag_q[head_idx]),
      .ot_k_i           (it_k_q[head_idx]),
      .ot_retire_o      (ot_retire),
      .ot_release_o     (ot_release),
      .ot_release_bank_o(ot_release_bank),
      .tb_full_i        (tb_full),
      .tb_bits_i        (tb_bits),
      .tb_take_o        (tb_take),
      .dc_valid_o       (dc_valid_o),
      .dc_ready_i       (dc_ready_i),
      .dc_first_o       (dc_first_o),
      .dc_last_o        (dc_last_o),
      .dc_abort_o       (dc_abort_o),
      .dc_ch_o          (dc_ch_o),
      .dc_tag_o         (dc_tag_o),
      .dc_msg_idx_o     (dc_msg_idx_o),
      .dc_byte_o        (dc_byte_o),
      .dc_hard_o        (dc_hard_o),
      .dc_kept_o        (dc_kept_o),
      .dc_prev_o        (dc_prev_o),
      .dc_st_valid_o    (dc_st_valid_o),
      .dc_st_ch_o       (dc_st_ch_o),
      .dc_st_id_o       (dc_st_id_o),
      .dc_st_inc_o      (dc_st_inc_o),
      .ot_busy_o        (ot_busy)
  );

  assign dc_busy_o = sc_busy | it_busy | ot_busy;

endmodule
