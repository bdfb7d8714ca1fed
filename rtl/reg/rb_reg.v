// Registers, statistics and interrupts
module rb_reg #(
    parameter ST_PORTS = 9
) (
    input  wire clk,
    input  wire rst_n,
    input  wire [15:0] paddr,
    input  wire psel,
    input  wire penable,
    input  wire pwrite,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire irq_o,
    output wire [63:0] rg_ch_enable_o,
    output wire [63:0] rg_ch_start_o,
    output wire [127:0] rg_ch_epoch_o,
    output wire [2047:0] rg_ch_step_o,
    output wire [1023:0] rg_ch_alarm_o,
    output wire [63:0] rg_alarm_o,
    output wire [63:0] rg_uw_o,
    output wire [15:0] rg_det_thr_o,
    output wire [7:0] rg_hdr_thr_o,
    output wire [31:0] rg_tim_loop_o,
    output wire [31:0] rg_car_loop_o,
    output wire [31:0] rg_agc_o,
    output wire [15:0] rg_lock_thr_o,
    output wire [19:0] rg_punct23_o,
    output wire [19:0] rg_punct34_o,
    output wire [31:0] rg_crc_poly_o,
    output wire [5:0] rg_crc_degree_o,
    output wire rg_crc_reflect_o,
    output wire [31:0] rg_crc_init_o,
    output wire [31:0] rg_crc_xorout_o,
    output wire [39:6] rg_ring_base_o,
    output wire [15:0] rg_ring_size_o,
    output wire rg_ring_enable_o,
    output wire rg_ring_start_o,
    output wire [15:0] rg_ring_cons_o,
    input  wire [15:0] rc_ring_prod_i,
    input  wire [15:0] rc_ring_fail_slot_i,
    input  wire [15:0] rc_ring_fail_later_i,
    input  wire [15:0] rc_ring_rsvd_i,
    input  wire rc_ring_idle_i,
    input  wire rc_ring_stopped_i,
    input  wire rc_published_i,
    input  wire rc_axi_err_i,
    input  wire rc_drop_i,
    input  wire [1:0] ln_lane_err_i,
    input  wire [1:0] ln_hdr_err_i,
    input  wire [1:0] ln_overflow_i,
    input  wire pa_alarm_set_i,
    input  wire [5:0] pa_alarm_ch_i,
    input  wire [63:0] busy_i,
    input  wire [ST_PORTS-1:0] st_valid_i,
    input  wire [ST_PORTS*6-1:0] st_ch_i,
    input  wire [ST_PORTS*4-1:0] st_id_i,
    input  wire [ST_PORTS*16-1:0] st_inc_i
);

  // placeholder until the unit is written
  assign prdata = 0;
  assign pready = 0;
  assign pslverr = 0;
  assign irq_o = 0;
  assign rg_ch_enable_o = 0;
  assign rg_ch_start_o = 0;
  assign rg_ch_epoch_o = 0;
  assign rg_ch_step_o = 0;
  assign rg_ch_alarm_o = 0;
  assign rg_alarm_o = 0;
  assign rg_uw_o = 0;
  assign rg_det_thr_o = 0;
  assign rg_hdr_thr_o = 0;
  assign rg_tim_loop_o = 0;
  assign rg_car_loop_o = 0;
  assign rg_agc_o = 0;
  assign rg_lock_thr_o = 0;
  assign rg_punct23_o = 0;
  assign rg_punct34_o = 0;
  assign rg_crc_poly_o = 0;
  assign rg_crc_degree_o = 0;
  assign rg_crc_reflect_o = 0;
  assign rg_crc_init_o = 0;
  assign rg_crc_xorout_o = 0;
  assign rg_ring_base_o = 0;
  assign rg_ring_size_o = 0;
  assign rg_ring_enable_o = 0;
  assign rg_ring_start_o = 0;
  assign rg_ring_cons_o = 0;

endmodule
