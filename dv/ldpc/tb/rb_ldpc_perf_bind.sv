// LDPC pool performance monitor binding
bind rb_ldpc_tb rb_ldpc_perf_mon u_perf (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_tvalid      (s_axis_tvalid),
    .s_tready      (s_axis_tready),
    .s_tlast       (s_axis_tlast),
    .m_tvalid      (m_axis_tvalid),
    .m_tready      (m_axis_tready),
    .m_tdata       (m_axis_tdata),
    .m_tlast       (m_axis_tlast),
    .core_busy     ({u_dut.g_core[1].u_core.busy_o, u_dut.g_core[0].u_core.busy_o}),
    .core_ld_start ({u_dut.g_core[1].u_core.ld_start_i, u_dut.g_core[0].u_core.ld_start_i}),
    .core_res_valid({u_dut.g_core[1].u_core.res_valid_o, u_dut.g_core[0].u_core.res_valid_o}),
    .core_res_done ({u_dut.g_core[1].u_core.res_done_i, u_dut.g_core[0].u_core.res_done_i})
);
