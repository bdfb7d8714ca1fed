// LDPC pool checker binds
bind rb_ldpc rb_ldpc_axis_chk #(
    .SINK(1'b1)
) u_in_axis_chk (
    .clk   (clk),
    .rst_n (rst_sync_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata (s_axis_tdata),
    .tlast (s_axis_tlast)
);

bind rb_ldpc rb_ldpc_axis_chk #(
    .SINK(1'b0)
) u_out_axis_chk (
    .clk   (clk),
    .rst_n (rst_sync_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tlast (m_axis_tlast)
);

bind rb_ldpc rb_ldpc_apb_chk u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_sync_n),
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

bind rb_ldpc rb_ldpc_pool_chk #(
    .CORES(CORES)
) u_pool_chk (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .hdr_accept (hdr_accept),
    .st_depart  (st_depart),
    .oq_valid   (oq_valid),
    .oq_err     (oq_data[LDPC_OQ_ERR_LSB+:LDPC_ERR_W]),
    .oq_core    (oq_data[LDPC_OQ_CORE_LSB+:LDPC_CORE_W]),
    .res_valid  (res_valid),
    .res_rd     (res_rd),
    .core_busy  (core_busy),
    .in_idle    (in_idle),
    .out_idle   (out_idle),
    .oq_count   (oq_count)
);

bind rb_fifo rb_fifo_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push_i),
    .pop  (pop_i),
    .valid(valid_o),
    .full (full_o),
    .count(count_o)
);

bind rb_ldpc_in rb_ldpc_in_chk #(
    .CORES(CORES)
) u_in_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tvalid     (s_axis_tvalid_i),
    .tready     (s_axis_tready_o),
    .tlast      (s_axis_tlast_i),
    .loading    (state_q == ST_LOAD),
    .head_beat  (head_beat),
    .head_load  (head_beat && !s_axis_tlast_i && hdr_enabled),
    .head_core  (pick_core),
    .packet_core(core_q),
    .restart    (restart),
    .filling    (fill_active_q),
    .emit_last  (emit_last),
    .fill       (fill_q),
    .fill_z     (fill_z),
    .oq_push    (oq_push_o),
    .oq_full    (oq_full_i),
    .ld_free    (ld_free_i),
    .ld_we      (ld_we_o),
    .ld_col     (ld_col_o),
    .ld_start   (ld_start_o),
    .ld_nb      (ld_params_o[LDPC_PAR_NB_LSB+:LDPC_NB_W])
);

bind rb_ldpc_table rb_ldpc_table_chk #(
    .CORES(CORES)
) u_table_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .acc_req    (acc_req_i),
    .acc_done   (acc_done_o),
    .prof_enable(prof_enable_o),
    .prof_params(prof_params_o),
    .prof_busy  (prof_busy_o),
    .hdr_accept (hdr_accept_i),
    .hdr_prof   (hdr_prof_i),
    .st_depart  (st_depart_i),
    .st_prof    (st_prof_i),
    .table_write(table_write),
    .table_prof (prof),
    .tbl_req    (tbl_req_i),
    .tbl_gnt    (tbl_gnt_o)
);

bind rb_ldpc_out rb_ldpc_out_chk #(
    .CORES(CORES)
) u_out_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .oq_valid    (oq_valid_i),
    .oq_pop      (oq_pop_o),
    .issue_status(issue_status),
    .head_err    (head_err),
    .head_core   (head_core),
    .res_valid   (res_valid_i),
    .res_rd      (res_rd_o),
    .res_done    (res_done_o),
    .buffer_push (stage_valid_q),
    .buffer_full (buffer_full),
    .tvalid      (m_axis_tvalid_o),
    .tready      (m_axis_tready_i),
    .beat_err    (buffer_beat[LDPC_ST_ERR_LSB+:LDPC_ERR_W]),
    .beat_k      (buffer_beat[LDPC_ST_K_LSB+:LDPC_K_W]),
    .tlast       (m_axis_tlast_o),
    .st_depart   (st_depart_o)
);

bind rb_ldpc_reg rb_ldpc_reg_chk u_reg_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel_i),
    .penable   (penable_i),
    .pready    (pready_o),
    .acc_req   (acc_req_o),
    .acc_done  (acc_done_i),
    .pending   (pending_q),
    .irq_event (irq_event),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .irq       (irq_o),
    .stat_clear(stat_clear_q),
    .pkt_in    (stat_word[STAT_PKT_IN]),
    .hdr_accept(hdr_accept_i)
);
