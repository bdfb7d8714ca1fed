// Test plan cover points

// lane ingest: spacing holds and lane errors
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

// header results: every rate and message count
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

  genvar n;
  generate
    for (n = 0; n < 8; n = n + 1) begin : g_count
      c_count :
      cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == n);
    end
  endgenerate

  c_header_error :
  cover property (@(posedge clk) disable iff (!rst_n) header_error);
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow);

endmodule

// decoder scheduler: a channel's next burst behind its live one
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

// ring admission and producer wrap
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

// registers, statistics, interrupt causes and resets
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

  localparam GLOBALS = 33;
  localparam [GLOBALS*16-1:0] GLOBAL_ADDR = {
    RB_REG_ID,
    RB_REG_STATUS,
    RB_REG_UW_LO,
    RB_REG_UW_HI,
    RB_REG_DET_THR,
    RB_REG_HDR_THR,
    RB_REG_TIM_LOOP,
    RB_REG_CAR_LOOP,
    RB_REG_AGC,
    RB_REG_LOCK_THR,
    RB_REG_PUNCT23,
    RB_REG_PUNCT34,
    RB_REG_CRC_POLY,
    RB_REG_CRC_CFG,
    RB_REG_CRC_INIT,
    RB_REG_CRC_XOROUT,
    RB_REG_RING_BASE_LO,
    RB_REG_RING_BASE_HI,
    RB_REG_RING_SIZE,
    RB_REG_RING_CTRL,
    RB_REG_RING_PROD,
    RB_REG_RING_CONS,
    RB_REG_RING_FAIL,
    RB_REG_RING_RSVD,
    RB_REG_IRQ_STATUS,
    RB_REG_IRQ_ENABLE,
    RB_REG_IRQ_COAL,
    RB_REG_LANE_ERR,
    RB_REG_AXI_ERR,
    RB_REG_DRAINED_LO,
    RB_REG_DRAINED_HI,
    RB_REG_ALARM_LO,
    RB_REG_ALARM_HI
  };

  // Read-only registers ignore writes, so only the others need a write.
  localparam [GLOBALS-1:0] READ_ONLY = {
    1'b1, 1'b1, {18{1'b0}}, 1'b1, 1'b0, 1'b1, 1'b1, {5{1'b0}}, 1'b1, 1'b1, 1'b0, 1'b0
  };

  localparam [15:0] CH_END = RB_REG_CH_BASE + 16'd64 * RB_REG_CH_STRIDE;
  localparam [15:0] ST_END = RB_REG_ST_BASE + 16'd64 * RB_REG_ST_STRIDE;

  wire read = complete && !pwrite && !pslverr;
  wire write = complete && pwrite && !pslverr;
  wire in_ch = addr >= RB_REG_CH_BASE && addr < CH_END;
  wire in_st = addr >= RB_REG_ST_BASE && addr < ST_END;
  wire [3:0] st_counter = addr[5:2];

  genvar r;
  generate
    for (r = 0; r < GLOBALS; r = r + 1) begin : g_global
      localparam [15:0] ADDR = GLOBAL_ADDR[(GLOBALS-1-r)*16+:16];
      c_read :
      cover property (@(posedge clk) disable iff (!rst_n) read && addr == ADDR);
      if (!READ_ONLY[GLOBALS-1-r]) begin : g_write
        c_write :
        cover property (@(posedge clk) disable iff (!rst_n) write && addr == ADDR);
      end
    end
    for (r = 0; r < 4; r = r + 1) begin : g_channel
      c_read :
      cover property (@(posedge clk) disable iff (!rst_n) read && in_ch && addr[3:2] == r);
      if (r != 3) begin : g_write
        c_write :
        cover property (@(posedge clk) disable iff (!rst_n) write && in_ch && addr[3:2] == r);
      end
    end
    for (r = 0; r < RB_ST_COUNTERS; r = r + 1) begin : g_counter
      c_read :
      cover property (@(posedge clk) disable iff (!rst_n) read && in_st && st_counter == r);
      c_clear :
      cover property (@(posedge clk) disable iff (!rst_n) write && in_st && st_counter == r);
    end
  endgenerate

  c_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) complete && pslverr);

  // statistics events by counter
  logic [RB_ST_COUNTERS-1:0] st_event;
  always_comb begin
    st_event = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (st_valid[p] && st_id[p*4+:4] < RB_ST_COUNTERS) begin
        st_event[st_id[p*4+:4]] = 1'b1;
      end
    end
  end

  generate
    for (r = 0; r < RB_ST_COUNTERS; r = r + 1) begin : g_event
      c_count :
      cover property (@(posedge clk) disable iff (!rst_n) st_event[r]);
    end
    for (r = 1; r < RB_IRQ_W; r = r + 1) begin : g_cause
      c_cause :
      cover property (@(posedge clk) disable iff (!rst_n) cause[r]);
    end
  endgenerate

  c_records_by_count :
  cover property (@(posedge clk) disable iff (!rst_n) count_event);
  c_records_by_timer :
  cover property (@(posedge clk) disable iff (!rst_n) timer_event);

  // channel disabled while its burst is in flight
  c_disable_busy :
  cover property (@(posedge clk) disable iff (!rst_n) |($past(ch_enable) & ~ch_enable & busy));

  // reset asserted while a channel is busy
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
