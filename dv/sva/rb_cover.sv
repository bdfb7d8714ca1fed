// Cover point binds
bind rb_ing rb_ing_cover u_ing_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .hold           (cand_wait && run_q),
    .issue          (issue),
    .issue_released (issue && release_mask[cand_ch]),
    .issue_after_gap(issue && !busy_q[cand_ch] && slot_used_q != 0),
    .lane_error     (accept && !in_lane),
    .disabled_drop  (accept && in_lane && !cand_enabled),
    .gain_held      (gain_we && upd_hold_q)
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
