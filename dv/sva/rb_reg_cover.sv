// Register cover points
module rb_reg_cover #(
    parameter PORTS = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               complete,
    input logic               pwrite,
    input logic               pslverr,
    input logic [       15:0] addr,
    input logic [ PORTS-1:0]  st_valid,
    input logic [PORTS*4-1:0] st_id,
    input logic [        6:1] cause,
    input logic               count_event,
    input logic               timer_event,
    input logic [       63:0] ch_enable,
    input logic [       63:0] busy
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  localparam [15:0] CH_END = RB_REG_CH_BASE + 16'd64 * RB_REG_CH_STRIDE;
  localparam [15:0] ST_END = RB_REG_ST_BASE + 16'd64 * RB_REG_ST_STRIDE;

  wire read = complete && !pwrite && !pslverr;
  wire write = complete && pwrite && !pslverr;
  wire in_ch = addr >= RB_REG_CH_BASE && addr < CH_END;
  wire in_st = addr >= RB_REG_ST_BASE && addr < ST_END;
  wire [3:0] offset = addr[3:0];
  wire [3:0] counter = addr[5:2];

  // read every global register, write the writable ones
  c_read_id :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_ID);
  c_read_status :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_STATUS);
  c_read_uw_lo :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_UW_LO);
  c_write_uw_lo :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_UW_LO);
  c_read_uw_hi :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_UW_HI);
  c_write_uw_hi :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_UW_HI);
  c_read_det_thr :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_DET_THR);
  c_write_det_thr :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_DET_THR);
  c_read_hdr_thr :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_HDR_THR);
  c_write_hdr_thr :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_HDR_THR);
  c_read_tim_loop :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_TIM_LOOP);
  c_write_tim_loop :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_TIM_LOOP);
  c_read_car_loop :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_CAR_LOOP);
  c_write_car_loop :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_CAR_LOOP);
  c_read_agc :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_AGC);
  c_write_agc :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_AGC);
  c_read_lock_thr :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_LOCK_THR);
  c_write_lock_thr :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_LOCK_THR);
  c_read_punct23 :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_PUNCT23);
  c_write_punct23 :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_PUNCT23);
  c_read_punct34 :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_PUNCT34);
  c_write_punct34 :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_PUNCT34);
  c_read_crc_poly :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_CRC_POLY);
  c_write_crc_poly :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_CRC_POLY);
  c_read_crc_cfg :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_CRC_CFG);
  c_write_crc_cfg :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_CRC_CFG);
  c_read_crc_init :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_CRC_INIT);
  c_write_crc_init :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_CRC_INIT);
  c_read_crc_xorout :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_CRC_XOROUT);
  c_write_crc_xorout :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_CRC_XOROUT);
  c_read_ring_base_lo :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_RING_BASE_LO);
  c_write_ring_base_lo :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_RING_BASE_LO);
  c_read_ring_base_hi :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_RING_BASE_HI);
  c_write_ring_base_hi :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_RING_BASE_HI);
  c_read_ring_size :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_RING_SIZE);
  c_write_ring_size :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_RING_SIZE);
  c_read_ring_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_RING_CTRL);
  c_write_ring_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_RING_CTRL);
  c_read_ring_prod :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_RING_PROD);
  c_read_ring_cons :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_RING_CONS);
  c_write_ring_cons :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_RING_CONS);
  c_read_ring_fail :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_RING_FAIL);
  c_read_ring_rsvd :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_RING_RSVD);
  c_read_irq_status :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_IRQ_STATUS);
  c_write_irq_status :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_IRQ_STATUS);
  c_read_irq_enable :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_IRQ_ENABLE);
  c_write_irq_enable :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_IRQ_ENABLE);
  c_read_irq_coal :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_IRQ_COAL);
  c_write_irq_coal :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_IRQ_COAL);
  c_read_lane_err :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_LANE_ERR);
  c_write_lane_err :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_LANE_ERR);
  c_read_axi_err :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_AXI_ERR);
  c_write_axi_err :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_AXI_ERR);
  c_read_drained_lo :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_DRAINED_LO);
  c_read_drained_hi :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_DRAINED_HI);
  c_read_alarm_lo :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_ALARM_LO);
  c_write_alarm_lo :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_ALARM_LO);
  c_read_alarm_hi :
  cover property (@(posedge clk) disable iff (!rst_n) read && addr == RB_REG_ALARM_HI);
  c_write_alarm_hi :
  cover property (@(posedge clk) disable iff (!rst_n) write && addr == RB_REG_ALARM_HI);

  // access each channel register
  c_read_ch_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_ch && offset == RB_REG_CH_CTRL);
  c_write_ch_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_ch && offset == RB_REG_CH_CTRL);
  c_read_ch_step :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_ch && offset == RB_REG_CH_STEP);
  c_write_ch_step :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_ch && offset == RB_REG_CH_STEP);
  c_read_ch_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_ch && offset == RB_REG_CH_ALARM);
  c_write_ch_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_ch && offset == RB_REG_CH_ALARM);
  c_read_ch_status :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_ch && offset == RB_REG_CH_STATUS);

  // read and clear each statistics counter
  c_read_detected :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_DETECTED);
  c_clear_detected :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_DETECTED);
  c_read_no_header :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_NO_HEADER);
  c_clear_no_header :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_NO_HEADER);
  c_read_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_RESERVED);
  c_clear_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_RESERVED);
  c_read_messages :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_MESSAGES);
  c_clear_messages :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_MESSAGES);
  c_read_crc_fail :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_CRC_FAIL);
  c_clear_crc_fail :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_CRC_FAIL);
  c_read_bit_errors :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_BIT_ERRORS);
  c_clear_bit_errors :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_BIT_ERRORS);
  c_read_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_DROPPED);
  c_clear_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_DROPPED);
  c_read_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_ABORTED);
  c_clear_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_ABORTED);
  c_read_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_OVERFLOW);
  c_clear_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_OVERFLOW);
  c_read_lock_loss :
  cover property (@(posedge clk) disable iff (!rst_n) read && in_st && counter == RB_ST_LOCK_LOSS);
  c_clear_lock_loss :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_st && counter == RB_ST_LOCK_LOSS);

  c_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) complete && pslverr);

  // collect statistics events by counter
  logic [RB_ST_COUNTERS-1:0] st_event;
  always_comb begin
    st_event = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (st_valid[p] && st_id[p*4+:4] < RB_ST_COUNTERS) begin
        st_event[st_id[p*4+:4]] = 1'b1;
      end
    end
  end

  c_event_detected :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_DETECTED]);
  c_event_no_header :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_NO_HEADER]);
  c_event_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_RESERVED]);
  c_event_messages :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_MESSAGES]);
  c_event_crc_fail :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_CRC_FAIL]);
  c_event_bit_errors :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_BIT_ERRORS]);
  c_event_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_DROPPED]);
  c_event_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_ABORTED]);
  c_event_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_OVERFLOW]);
  c_event_lock_loss :
  cover property (@(posedge clk) disable iff (!rst_n) st_event[RB_ST_LOCK_LOSS]);

  // raise each interrupt cause
  c_cause_lane :
  cover property (@(posedge clk) disable iff (!rst_n) cause[RB_IRQ_LANE]);
  c_cause_header :
  cover property (@(posedge clk) disable iff (!rst_n) cause[RB_IRQ_HEADER]);
  c_cause_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) cause[RB_IRQ_OVERFLOW]);
  c_cause_drop :
  cover property (@(posedge clk) disable iff (!rst_n) cause[RB_IRQ_DROP]);
  c_cause_axi :
  cover property (@(posedge clk) disable iff (!rst_n) cause[RB_IRQ_AXI]);
  c_cause_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) cause[RB_IRQ_ALARM]);

  c_records_by_count :
  cover property (@(posedge clk) disable iff (!rst_n) count_event);
  c_records_by_timer :
  cover property (@(posedge clk) disable iff (!rst_n) timer_event);

  // disable a channel while its burst is in flight
  c_disable_busy :
  cover property (@(posedge clk) disable iff (!rst_n) |($past(ch_enable) & ~ch_enable & busy));

  // assert reset while a channel is busy
  c_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(|busy));

endmodule
