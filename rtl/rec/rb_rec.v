// Records and ring
module rb_rec #(
    parameter CHANNELS = 64,
    parameter CH_W = 6,
    parameter TAG_W = 4,
    parameter IDX_W = 3,
    parameter RING_W = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [CHANNELS-1:0] rg_ch_enable_i,
    input wire [39:6] rg_ring_base_i,
    input wire [RING_W-1:0] rg_ring_size_i,
    input wire rg_ring_enable_i,
    input wire rg_ring_start_i,
    input wire [RING_W-1:0] rg_ring_cons_i,
    input wire pa_valid_i,
    output wire pa_ready_o,
    input wire pa_abort_i,
    input wire pa_killed_i,
    input wire pa_final_i,
    input wire [CH_W-1:0] pa_ch_i,
    input wire [TAG_W-1:0] pa_tag_i,
    input wire [IDX_W-1:0] pa_msg_idx_i,
    input wire [IDX_W-1:0] pa_count_i,
    input wire [1:0] pa_rate_i,
    input wire pa_spare_i,
    input wire [255:0] pa_bits_i,
    input wire pa_crc_ok_i,
    input wire [31:0] pa_crc_value_i,
    input wire [15:0] pa_bit_errors_i,
    input wire pa_lock_i,
    input wire pa_alarm_i,
    input wire [63:0] pa_time_i,
    input wire [15:0] pa_freq_i,
    input wire [15:0] pa_snr_i,
    input wire [15:0] pa_bseq_i,
    output wire [3:0] m_axi_awid,
    output wire [39:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [15:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [3:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [RING_W-1:0] rc_ring_prod_o,
    output wire [RING_W-1:0] rc_ring_fail_slot_o,
    output wire [RING_W-1:0] rc_ring_fail_later_o,
    output wire [RING_W-1:0] rc_ring_rsvd_o,
    output wire rc_ring_idle_o,
    output wire rc_ring_stopped_o,
    output wire rc_published_o,
    output wire rc_axi_err_o,
    output wire rc_drop_o,
    output wire rc_st_valid_o,
    output wire [CH_W-1:0] rc_st_ch_o,
    output wire [3:0] rc_st_id_o,
    output wire [15:0] rc_st_inc_o,
    output wire [CHANNELS-1:0] rc_busy_o
);

  `include "rb_defs.vh"

  localparam QUEUE_DEPTH = 2;
  localparam PEND_W = 3;
  localparam OUT_W = 3;
  localparam REC_W = 512;

  // record image fields that the queue does not carry
  localparam SEQ_LSB = 320;
  localparam SEQ_W = 32;
  localparam PAD_LSB = 480;
  localparam PAD_W = 32;
  localparam IMAGE_W = REC_W - SEQ_W - PAD_W;

  reg enable_q;
  reg stop_proc_q;

  wire stopped;
  wire running;
  wire b_error;
  wire publish;
  wire launch;
  wire [OUT_W-1:0] outstanding;
  wire [RING_W-1:0] prod;

  wire push;
  wire [CH_W-1:0] push_ch;
  wire push_last;
  wire [REC_W-1:0] push_record;
  wire [IMAGE_W-1:0] push_image;

  wire q_full;
  wire q_empty;
  wire q_valid;
  wire q_killed;
  wire q_last;
  wire q_discard;
  wire [IMAGE_W-1:0] q_image;
  wire [CH_W-1:0] q_ch;
  wire [REC_W-1:0] q_record;
  wire [QUEUE_DEPTH-1:0] q_entry_live;
  wire [QUEUE_DEPTH*CH_W-1:0] q_entry_ch;
  wire [QUEUE_DEPTH-1:0] q_entry_last;
  wire [QUEUE_DEPTH-1:0] q_entry_cut;

  wire [CHANNELS*PEND_W-1:0] drop_add;
  wire [CHANNELS*PEND_W-1:0] adm_drop_add;
  wire [CHANNELS*PEND_W-1:0] axi_drop_add;
  wire [CHANNELS*PEND_W-1:0] abort_add;
  wire [CHANNELS-1:0] adm_busy;
  wire [CHANNELS-1:0] queue_busy;
  wire [CHANNELS-1:0] axi_busy;
  wire [CHANNELS-1:0] drop_busy;
  wire unused_bid = |m_axi_bid;
  wire unused_fields = |{push_record[REC_W-1:PAD_LSB], push_record[SEQ_LSB+:SEQ_W]};

  // A disable or an error response is handled in the next clock, while the ring stage waits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      stop_proc_q <= 1'b0;
    end else begin
      enable_q    <= rg_ring_enable_i;
      stop_proc_q <= (enable_q && !rg_ring_enable_i) || b_error;
    end
  end

  assign running = rg_ring_enable_i && !stopped;

  // admission and burst table
  rb_rec_adm #(
      .CHANNELS   (CHANNELS),
      .CH_W       (CH_W),
      .TAG_W      (TAG_W),
      .IDX_W      (IDX_W),
      .RING_W     (RING_W),
      .OUT_W      (OUT_W),
      .PEND_W     (PEND_W),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .REC_W      (REC_W)
  ) u_adm (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (rg_ch_enable_i),
      .rg_ring_size_i (rg_ring_size_i),
      .rg_ring_cons_i (rg_ring_cons_i),
      .rg_ring_start_i(rg_ring_start_i),
      .running_i      (running),
      .stop_proc_i    (stop_proc_q),
      .stopped_i      (stopped),
      .prod_i         (prod),
      .publish_i      (publish),
      .outstanding_i  (outstanding),
      .pa_valid_i     (pa_valid_i),
      .pa_ready_o     (pa_ready_o),
      .pa_abort_i     (pa_abort_i),
      .pa_killed_i    (pa_killed_i),
      .pa_final_i     (pa_final_i),
      .pa_ch_i        (pa_ch_i),
      .pa_tag_i       (pa_tag_i),
      .pa_msg_idx_i   (pa_msg_idx_i),
      .pa_count_i     (pa_count_i),
      .pa_rate_i      (pa_rate_i),
      .pa_spare_i     (pa_spare_i),
      .pa_bits_i      (pa_bits_i),
      .pa_crc_ok_i    (pa_crc_ok_i),
      .pa_crc_value_i (pa_crc_value_i),
      .pa_bit_errors_i(pa_bit_errors_i),
      .pa_lock_i      (pa_lock_i),
      .pa_alarm_i     (pa_alarm_i),
      .pa_time_i      (pa_time_i),
      .pa_freq_i      (pa_freq_i),
      .pa_snr_i       (pa_snr_i),
      .pa_bseq_i      (pa_bseq_i),
      .q_full_i       (q_full),
      .q_discard_i    (q_discard),
      .q_entry_live_i (q_entry_live),
      .q_entry_ch_i   (q_entry_ch),
      .q_entry_last_i (q_entry_last),
      .q_entry_cut_i  (q_entry_cut),
      .push_o         (push),
      .push_ch_o      (push_ch),
      .push_last_o    (push_last),
      .push_record_o  (push_record),
      .drop_add_o     (adm_drop_add),
      .abort_add_o    (abort_add),
      .reserved_o     (rc_ring_rsvd_o),
      .busy_o         (adm_busy)
  );

  // drop the sequence and padding words from the queued image
  assign push_image = {push_record[PAD_LSB-1:SEQ_LSB+SEQ_W], push_record[SEQ_LSB-1:0]};
  assign q_record = {
    {PAD_W{1'b0}}, q_image[IMAGE_W-1:SEQ_LSB], {SEQ_W{1'b0}}, q_image[SEQ_LSB-1:0]
  };

  // records waiting for launch
  rb_rec_queue #(
      .DEPTH   (QUEUE_DEPTH),
      .WIDTH   (IMAGE_W),
      .CH_W    (CH_W),
      .CHANNELS(CHANNELS)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_enable_i  (rg_ch_enable_i),
      .flush_i      (stop_proc_q),
      .push_i       (push),
      .push_data_i  (push_image),
      .push_ch_i    (push_ch),
      .push_last_i  (push_last),
      .launch_i     (launch),
      .head_valid_o (q_valid),
      .head_killed_o(q_killed),
      .head_data_o  (q_image),
      .head_ch_o    (q_ch),
      .head_last_o  (q_last),
      .discard_o    (q_discard),
      .full_o       (q_full),
      .empty_o      (q_empty),
      .entry_live_o (q_entry_live),
      .entry_ch_o   (q_entry_ch),
      .entry_last_o (q_entry_last),
      .entry_cut_o  (q_entry_cut),
      .busy_o       (queue_busy)
  );

  // AXI4 writes and the producer index
  rb_rec_axi #(
      .CHANNELS(CHANNELS),
      .CH_W    (CH_W),
      .RING_W  (RING_W),
      .ADDR_W  (RB_AXI_ADDR_W),
      .DATA_W  (RB_AXI_DATA_W),
      .REC_W   (REC_W),
      .SEQ_LSB (SEQ_LSB),
      .SEQ_W   (SEQ_W),
      .MAX_OUT (RB_MAX_OUTSTANDING),
      .OUT_W   (OUT_W),
      .PEND_W  (PEND_W)
  ) u_axi (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_ring_base_i  (rg_ring_base_i),
      .rg_ring_size_i  (rg_ring_size_i),
      .rg_ring_enable_i(rg_ring_enable_i),
      .rg_ring_start_i (rg_ring_start_i),
      .stop_proc_i     (stop_proc_q),
      .q_valid_i       (q_valid),
      .q_killed_i      (q_killed),
      .q_ch_i          (q_ch),
      .q_last_i        (q_last),
      .q_record_i      (q_record),
      .launch_o        (launch),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .prod_o          (prod),
      .fail_slot_o     (rc_ring_fail_slot_o),
      .fail_later_o    (rc_ring_fail_later_o),
      .stopped_o       (stopped),
      .publish_o       (publish),
      .b_error_o       (b_error),
      .outstanding_o   (outstanding),
      .published_o     (rc_published_o),
      .axi_err_o       (rc_axi_err_o),
      .drop_add_o      (axi_drop_add),
      .busy_o          (axi_busy)
  );

  // dropped and aborted bursts into the statistics, drops from the stop and from an error response
  genvar c;
  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_drop_add
      assign drop_add[c*PEND_W+:PEND_W] = adm_drop_add[c*PEND_W+:PEND_W] + axi_drop_add[c*PEND_W+:PEND_W];
    end
  endgenerate

  rb_rec_drop #(
      .CHANNELS  (CHANNELS),
      .CH_W      (CH_W),
      .PEND_W    (PEND_W),
      .ST_ID_W   (RB_ST_ID_W),
      .ST_INC_W  (RB_ST_INC_W),
      .ST_DROPPED(RB_ST_DROPPED),
      .ST_ABORTED(RB_ST_ABORTED)
  ) u_drop (
      .clk        (clk),
      .rst_n      (rst_n),
      .drop_add_i (drop_add),
      .abort_add_i(abort_add),
      .st_valid_o (rc_st_valid_o),
      .st_ch_o    (rc_st_ch_o),
      .st_id_o    (rc_st_id_o),
      .st_inc_o   (rc_st_inc_o),
      .drop_o     (rc_drop_o),
      .pending_o  (drop_busy)
  );

  assign rc_ring_prod_o    = prod;
  assign rc_ring_stopped_o = stopped;
  assign rc_ring_idle_o    = (outstanding == {OUT_W{1'b0}}) && q_empty && !stop_proc_q;
  assign rc_busy_o         = adm_busy | queue_busy | axi_busy | drop_busy;

endmodule
