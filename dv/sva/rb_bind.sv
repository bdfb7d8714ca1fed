// Checker binds
bind rb_top rb_axis_chk u_lane0_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s0_axis_tvalid),
    .tready(s0_axis_tready),
    .tdata (s0_axis_tdata),
    .tuser (s0_axis_tuser)
);

bind rb_top rb_axis_chk u_lane1_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s1_axis_tvalid),
    .tready(s1_axis_tready),
    .tdata (s1_axis_tdata),
    .tuser (s1_axis_tuser)
);

bind rb_top rb_apb_chk u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .irq    (irq)
);

bind rb_top rb_axi_wr_chk u_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready)
);

bind rb_par rb_par_chk #(
    .OUT_DEPTH(OUT_DEPTH),
    .ITEM_W   (ITEM_W)
) u_par_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ch_enable(rg_ch_enable_i),
    .dc_valid(dc_valid_i),
    .dc_ready(dc_ready_o),
    .dc_first(dc_first_i),
    .dc_last(dc_last_i),
    .dc_abort(dc_abort_i),
    .dc_ch(dc_ch_i),
    .dc_tag(dc_tag_i),
    .dc_payload({dc_msg_idx_i, dc_byte_i, dc_hard_i, dc_kept_i, dc_prev_i}),
    .pa_valid(pa_valid_o),
    .pa_ready(pa_ready_i),
    .pa_abort(pa_abort_o),
    .pa_ch(pa_ch_o),
    .pa_tag(pa_tag_o),
    .out_item(out_item),
    .held(held_q),
    .out_count(out_count),
    .out_push(last_valid),
    .in_message_end(in_beat && in_last_q),
    .errors_valid(errors_valid),
    .crc_valid(crc_valid),
    .last_valid(last_valid),
    .last_abort(last_abort),
    .look_valid(in_beat && in_last_q),
    .look_ch(in_ch_q),
    .info_found(info_found),
    .look_write_clash(ln_bi_valid_i[in_ch_q[5]] &&
        (in_ch_q[5] ? u_info.post_addr[1] : u_info.post_addr[0]) == u_info.look_addr),
    .count_valid(count_valid),
    .count_fail(!crc_ok),
    .alarm_set(alarm_set),
    .st_valid(pa_st_valid_o),
    .alarm_set_out(pa_alarm_set_o),
    .busy(pa_busy_o)
);

bind rb_reg rb_reg_chk #(
    .PORTS(ST_PORTS)
) u_reg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .acc_stat(acc_stat_q),
    .acc_write(acc_write_q),
    .stat_issue(stat_issue),
    .stat_answer(stat_done || stat_done_q),
    .sweep(u_stat.sweep_q),
    .st_valid(st_valid_i),
    .port_full(u_stat.u_evq.port_full),
    .port_count({
      u_stat.u_evq.g_port[8].u_fifo.count_q,
      u_stat.u_evq.g_port[7].u_fifo.count_q,
      u_stat.u_evq.g_port[6].u_fifo.count_q,
      u_stat.u_evq.g_port[5].u_fifo.count_q,
      u_stat.u_evq.g_port[4].u_fifo.count_q,
      u_stat.u_evq.g_port[3].u_fifo.count_q,
      u_stat.u_evq.g_port[2].u_fifo.count_q,
      u_stat.u_evq.g_port[1].u_fifo.count_q,
      u_stat.u_evq.g_port[0].u_fifo.count_q
    }),
    .queue_count(u_stat.u_evq.count_q),
    .inc_valid(u_stat.inc_valid),
    .inc_take(u_stat.inc_take),
    .read_inc(u_stat.read_valid_q && u_stat.read_kind_q == 2'd0),
    .update_inc(u_stat.update_valid_q && u_stat.update_kind_q == 2'd0),
    .irq_status(u_irq.status_q),
    .irq_enable(u_irq.enable_q),
    .irq(irq_o),
    .ch_enable(rg_ch_enable_o),
    .ch_start(rg_ch_start_o),
    .ch_epoch(rg_ch_epoch_o),
    .ring_enable(rg_ring_enable_o),
    .ring_start(rg_ring_start_o),
    .ring_idle(rc_ring_idle_i)
);

bind rb_det rb_det_chk #(
    .LANE(LANE)
) u_det_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (rg_ch_start_i),
    .arm_post  (sp_arm_valid_i),
    .arm_ch    (sp_arm_ch_i),
    .arm_abort (sp_arm_abort_i),
    .arm_len   (sp_arm_len_i),
    .mb_valid  (u_ctl.mb_valid_q),
    .mb_take   (u_ctl.take_s21),
    .mb_take_ch(u_ctl.it_ch_i),
    .item      (keep_s0),
    .item_ch   (ch_s0),
    .item_final(final_s0),
    .cordic_in (valid_q[CORDIC_IN]),
    .cordic_out(cordic_valid),
    .ctl_valid (u_ctl.valid_s22),
    .open      (u_ctl.open_s24),
    .rearm     (u_ctl.rearm_s24),
    .timeout   (u_ctl.timeout_s24),
    .lost      (u_ctl.lost_s24),
    .event_ch  (u_ctl.ch_s24),
    .event_sym (u_ctl.sym_s23),
    .seed      (dt_cs_valid_o),
    .seed_ch   (dt_cs_ch_o),
    .seed_hdr  (dt_cs_hdr_sym_o),
    .tseed     (dt_tseed_valid_o),
    .tseed_ch  (dt_tseed_ch_o),
    .stat      (dt_st_valid_o),
    .stat_ch   (dt_st_ch_o)
);

bind rb_car rb_car_chk u_car_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (rg_ch_start_i),
    .item      (tm_valid_i),
    .item_ch   (tm_ch_i),
    .post      (mb_post),
    .post_ch   (dt_cs_ch_i),
    .mb_valid  (mb_pend_q),
    .take      (mb_take),
    .take_ch   (ch_c0),
    .take_stale(seed_stale_c0),
    .take_gap  (seed_gap_c0),
    .burst     (start_c1),
    .burst_ch  (ch_c1),
    .out       (cr_valid_o),
    .out_ch    (cr_ch_o),
    .out_pos   (cr_pos_o)
);

bind rb_hdr rb_hdr_chk u_hdr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (rg_ch_start_i),
    .launch     (launch_h1),
    .launch_ch  (ch_h1),
    .res_post   (res_we),
    .res_post_ch(res_waddr),
    .res_take   (commit_live_h1 && (state_h1 == ST_WAIT)),
    .res_take_ch(ch_h1),
    .res_event  (result_commit),
    .pay_event  (event_live),
    .wr_valid   (sp_wr_valid_o),
    .wr_ch      (sp_wr_ch_o),
    .wr_addr    (sp_wr_addr_o),
    .tk_valid   (sp_tk_valid_o),
    .tk_ch      (sp_tk_ch_o),
    .bd_valid   (sp_bd_valid_o),
    .bd_ch      (sp_bd_ch_o),
    .bd_start   (sp_bd_start_o),
    .ab_valid   (sp_ab_valid_o),
    .ab_ch      (sp_ab_ch_o),
    .ab_resume  (sp_ab_resume_o),
    .free_valid (dc_free_valid_i),
    .free_ch    (dc_free_ch_i),
    .free_ptr   (dc_free_ptr_i),
    .arm_valid  (sp_arm_valid_o),
    .arm_ch     (sp_arm_ch_o),
    .arm_abort  (sp_arm_abort_o)
);
