// Records and ring
module rb_rec (
    input  wire clk,
    input  wire rst_n,
    input  wire [63:0] rg_ch_enable_i,
    input  wire [39:6] rg_ring_base_i,
    input  wire [15:0] rg_ring_size_i,
    input  wire rg_ring_enable_i,
    input  wire rg_ring_start_i,
    input  wire [15:0] rg_ring_cons_i,
    input  wire pa_valid_i,
    output wire pa_ready_o,
    input  wire pa_abort_i,
    input  wire [5:0] pa_ch_i,
    input  wire [3:0] pa_tag_i,
    input  wire [2:0] pa_msg_idx_i,
    input  wire [2:0] pa_count_i,
    input  wire [1:0] pa_rate_i,
    input  wire pa_spare_i,
    input  wire [255:0] pa_bits_i,
    input  wire pa_crc_ok_i,
    input  wire [31:0] pa_crc_value_i,
    input  wire [15:0] pa_bit_errors_i,
    input  wire pa_lock_i,
    input  wire pa_alarm_i,
    input  wire [63:0] pa_time_i,
    input  wire [15:0] pa_freq_i,
    input  wire [15:0] pa_snr_i,
    input  wire [15:0] pa_bseq_i,
    output wire [3:0] m_axi_awid,
    output wire [39:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input  wire m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [15:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input  wire m_axi_wready,
    input  wire [3:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    input  wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [15:0] rc_ring_prod_o,
    output wire [15:0] rc_ring_fail_slot_o,
    output wire [15:0] rc_ring_fail_later_o,
    output wire [15:0] rc_ring_rsvd_o,
    output wire rc_ring_idle_o,
    output wire rc_ring_stopped_o,
    output wire rc_published_o,
    output wire rc_axi_err_o,
    output wire rc_drop_o,
    output wire rc_st_valid_o,
    output wire [5:0] rc_st_ch_o,
    output wire [3:0] rc_st_id_o,
    output wire [15:0] rc_st_inc_o,
    output wire [63:0] rc_busy_o
);

  // placeholder until the unit is written
  assign pa_ready_o = 0;
  assign m_axi_awid = 0;
  assign m_axi_awaddr = 0;
  assign m_axi_awlen = 0;
  assign m_axi_awsize = 0;
  assign m_axi_awburst = 0;
  assign m_axi_awcache = 0;
  assign m_axi_awprot = 0;
  assign m_axi_awvalid = 0;
  assign m_axi_wdata = 0;
  assign m_axi_wstrb = 0;
  assign m_axi_wlast = 0;
  assign m_axi_wvalid = 0;
  assign m_axi_bready = 0;
  assign rc_ring_prod_o = 0;
  assign rc_ring_fail_slot_o = 0;
  assign rc_ring_fail_later_o = 0;
  assign rc_ring_rsvd_o = 0;
  assign rc_ring_idle_o = 0;
  assign rc_ring_stopped_o = 0;
  assign rc_published_o = 0;
  assign rc_axi_err_o = 0;
  assign rc_drop_o = 0;
  assign rc_st_valid_o = 0;
  assign rc_st_ch_o = 0;
  assign rc_st_id_o = 0;
  assign rc_st_inc_o = 0;
  assign rc_busy_o = 0;

endmodule
