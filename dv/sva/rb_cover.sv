// Test plan cover points

// Ingest cover points
module rb_ing_cover (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic issue,
    input logic issue_released,
    input logic issue_after_gap,
    input logic lane_error,
    input logic disabled_drop
);

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold);
  c_held_then_issued :
  cover property (@(posedge clk) disable iff (!rst_n) hold ##1 issue);
  c_min_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) issue_released);
  c_long_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) issue_after_gap);
  c_lane_error :
  cover property (@(posedge clk) disable iff (!rst_n) lane_error);
  c_disabled_drop :
  cover property (@(posedge clk) disable iff (!rst_n) disabled_drop);

endmodule

// Header cover points
module rb_hdr_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       info_valid,
    input logic [1:0] info_rate,
    input logic [2:0] info_count,
    input logic       header_error,
    input logic       overflow
);

  c_rate_12 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_rate == 2'd0);
  c_rate_23 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_rate == 2'd1);
  c_rate_34 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_rate == 2'd2);

  c_count_1 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd0);
  c_count_2 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd1);
  c_count_3 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd2);
  c_count_4 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd3);
  c_count_5 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd4);
  c_count_6 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd5);
  c_count_7 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd6);
  c_count_8 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd7);

  c_header_error :
  cover property (@(posedge clk) disable iff (!rst_n) header_error);
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow);

endmodule

// Scheduler cover points
module rb_sched_cover (
    input logic clk,
    input logic rst_n,
    input logic second_burst,
    input logic marker,
    input logic fill_issue,
    input logic end_issue
);

  c_second_burst :
  cover property (@(posedge clk) disable iff (!rst_n) second_burst);
  c_abort_marker :
  cover property (@(posedge clk) disable iff (!rst_n) marker);
  c_fill_ticket :
  cover property (@(posedge clk) disable iff (!rst_n) fill_issue);
  c_end_ticket :
  cover property (@(posedge clk) disable iff (!rst_n) end_issue);

endmodule

// Ring cover points
module rb_ring_cover (
    input logic clk,
    input logic rst_n,
    input logic refuse_space,
    input logic admit_wrapped,
    input logic prod_wrap,
    input logic slot_wrap,
    input logic axi_error,
    input logic ring_enable,
    input logic ring_idle
);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_space);
  c_admit_wrapped :
  cover property (@(posedge clk) disable iff (!rst_n) admit_wrapped);
  c_prod_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) prod_wrap);
  c_slot_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) slot_wrap);
  c_axi_error :
  cover property (@(posedge clk) disable iff (!rst_n) axi_error);
  c_stop_by_enable :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(ring_enable) && !ring_idle);

endmodule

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

bind rb_ing rb_ing_cover u_ing_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .hold           (cand_wait && run_q),
    .issue          (issue),
    .issue_released (issue && release_mask[cand_ch]),
    .issue_after_gap(issue && !busy_q[cand_ch] && slot_used_q != 0),
    .lane_error     (accept && !in_lane),
    .disabled_drop  (accept && in_lane && !cand_enabled)
);

bind rb_hdr rb_hdr_cover u_hdr_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .info_valid  (sp_bi_valid_o),
    .info_rate   (sp_bi_rate_o),
    .info_count  (sp_bi_count_o),
    .header_error(sp_hdr_err_o),
    .overflow    (sp_overflow_o)
);

bind rb_dec_sched rb_sched_cover u_sched_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .second_burst(
        (sc_bd_valid_i[0] && d0_valid[{1'b0, sc_bd_ch_i[LCH_W-1:0]}]) ||
        (sc_bd_valid_i[1] && d0_valid[{1'b1, sc_bd_ch_i[2*LCH_W-1:LCH_W]}])),
    .marker      (do_marker),
    .fill_issue  (fill_go && pop_credit),
    .end_issue   (end_go && pop_credit)
);

bind rb_rec rb_ring_cover u_ring_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .refuse_space  (u_adm.in_fire && u_adm.is_first && u_adm.ch_on && u_adm.running_i &&
        u_adm.size_ok && !u_adm.space_ok),
    .admit_wrapped (u_adm.in_fire && u_adm.admit && !u_adm.prod_ahead),
    .prod_wrap     (u_axi.publish && !rg_ring_start_i && u_axi.prod_inc == rg_ring_size_i),
    .slot_wrap     (u_axi.launch && !rg_ring_start_i && u_axi.slot_inc == rg_ring_size_i),
    .axi_error     (u_axi.b_error),
    .ring_enable   (rg_ring_enable_i),
    .ring_idle     (rc_ring_idle_o)
);

bind rb_reg rb_reg_cover #(
    .PORTS(ST_PORTS)
) u_reg_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .complete   (complete),
    .pwrite     (pwrite),
    .pslverr    (pslverr),
    .addr       (addr),
    .st_valid   (st_valid_i),
    .st_id      (st_id_i),
    .cause      (irq_cause),
    .count_event(u_irq.count_event),
    .timer_event(u_irq.timer_event),
    .ch_enable  (rg_ch_enable_o),
    .busy       (busy_i)
);
