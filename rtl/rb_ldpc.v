// LDPC decoder pool
module rb_ldpc #(
    parameter CORES       = 2,
    parameter QUEUE_DEPTH = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    // input packets
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [127:0] s_axis_tdata,
    input  wire         s_axis_tlast,
    // output packets
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [127:0] m_axis_tdata,
    output wire         m_axis_tlast,
    // APB
    input  wire [ 13:0] paddr,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 31:0] pwdata,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    output wire         irq
);

  `include "rb_ldpc_defs.vh"
  `include "rb_ldpc_regs.vh"

  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);

  wire                                    rst_sync_n;

  // input to cores
  wire [                       CORES-1:0] ld_free;
  wire [                       CORES-1:0] ld_we;
  wire [                  LDPC_COL_W-1:0] ld_col;
  wire [               LDPC_COLUMN_W-1:0] ld_data;
  wire [                       CORES-1:0] ld_start;
  wire [                  LDPC_PAR_W-1:0] ld_params;

  // cores to table copies
  wire [                       CORES-1:0] tbl_req;
  wire [          CORES*LDPC_TADDR_W-1:0] tbl_addr;
  wire [                       CORES-1:0] tbl_gnt;
  wire [             CORES*LDPC_TE_W-1:0] tbl_data;

  // cores to output
  wire [                       CORES-1:0] res_valid;
  wire [            CORES*LDPC_RES_W-1:0] res_status;
  wire [                       CORES-1:0] res_rd;
  wire [             LDPC_OUT_BEAT_W-1:0] res_beat;
  wire [           CORES*LDPC_BEAT_W-1:0] res_data;
  wire [                       CORES-1:0] res_done;
  wire [                       CORES-1:0] core_busy;

  // order queue
  wire                                    oq_push;
  wire [                   LDPC_OQ_W-1:0] oq_push_data;
  wire                                    oq_pop;
  wire                                    oq_valid;
  wire                                    oq_full;
  wire [                   LDPC_OQ_W-1:0] oq_data;
  wire [                     COUNT_W-1:0] oq_count;

  // profiles and packets in the pool
  wire                                    ctrl_enable;
  wire [               LDPC_PROFILES-1:0] prof_enable;
  wire [    LDPC_PROFILES*LDPC_PAR_W-1:0] prof_params;
  wire [LDPC_PROFILES*LDPC_IN_BEAT_W-1:0] prof_last_beat;
  wire [      LDPC_PROFILES*LDPC_K_W-1:0] prof_k;
  wire [               LDPC_PROFILES-1:0] prof_busy;
  wire                                    hdr_accept;
  wire [                 LDPC_PROF_W-1:0] hdr_prof;
  wire                                    st_depart;
  wire [                 LDPC_PROF_W-1:0] st_prof;
  wire [                  LDPC_ERR_W-1:0] st_err;
  wire                                    st_parity;
  wire [                 LDPC_ITER_W-1:0] st_iter;
  wire                                    in_idle;
  wire                                    out_idle;

  // register access to the table unit
  wire                                    acc_req;
  wire                                    acc_write;
  wire [             LDPC_APB_ADDR_W-1:2] acc_addr;
  wire [                            31:0] acc_wdata;
  wire                                    acc_done;
  wire [                            31:0] acc_rdata;
  wire                                    acc_err;

  rb_rst_sync u_rst_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n_o(rst_sync_n)
  );

  rb_ldpc_in #(
      .CORES(CORES)
  ) u_in (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .s_axis_tvalid_i (s_axis_tvalid),
      .s_axis_tready_o (s_axis_tready),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tlast_i  (s_axis_tlast),
      .ctrl_enable_i   (ctrl_enable),
      .prof_enable_i   (prof_enable),
      .prof_params_i   (prof_params),
      .prof_last_beat_i(prof_last_beat),
      .prof_k_i        (prof_k),
      .hdr_accept_o    (hdr_accept),
      .hdr_prof_o      (hdr_prof),
      .oq_full_i       (oq_full),
      .oq_push_o       (oq_push),
      .oq_data_o       (oq_push_data),
      .ld_free_i       (ld_free),
      .ld_we_o         (ld_we),
      .ld_col_o        (ld_col),
      .ld_data_o       (ld_data),
      .ld_start_o      (ld_start),
      .ld_params_o     (ld_params),
      .idle_o          (in_idle)
  );

  rb_fifo #(
      .WIDTH(LDPC_OQ_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_order_queue (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .push_i     (oq_push),
      .push_data_i(oq_push_data),
      .pop_i      (oq_pop),
      .valid_o    (oq_valid),
      .full_o     (oq_full),
      .data_o     (oq_data),
      .count_o    (oq_count)
  );

  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : g_core
      rb_ldpc_core #(
          .CORE_ID(c)
      ) u_core (
          .clk         (clk),
          .rst_n       (rst_sync_n),
          .ld_free_o   (ld_free[c]),
          .ld_we_i     (ld_we[c]),
          .ld_col_i    (ld_col),
          .ld_data_i   (ld_data),
          .ld_start_i  (ld_start[c]),
          .ld_params_i (ld_params),
          .tbl_req_o   (tbl_req[c]),
          .tbl_addr_o  (tbl_addr[c*LDPC_TADDR_W+:LDPC_TADDR_W]),
          .tbl_gnt_i   (tbl_gnt[c]),
          .tbl_data_i  (tbl_data[c*LDPC_TE_W+:LDPC_TE_W]),
          .res_valid_o (res_valid[c]),
          .res_status_o(res_status[c*LDPC_RES_W+:LDPC_RES_W]),
          .res_rd_i    (res_rd[c]),
          .res_beat_i  (res_beat),
          .res_data_o  (res_data[c*LDPC_BEAT_W+:LDPC_BEAT_W]),
          .res_done_i  (res_done[c]),
          .busy_o      (core_busy[c])
      );
    end
  endgenerate

  rb_ldpc_table #(
      .CORES      (CORES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .acc_req_i       (acc_req),
      .acc_write_i     (acc_write),
      .acc_addr_i      (acc_addr),
      .acc_wdata_i     (acc_wdata),
      .acc_done_o      (acc_done),
      .acc_rdata_o     (acc_rdata),
      .acc_err_o       (acc_err),
      .prof_enable_o   (prof_enable),
      .prof_params_o   (prof_params),
      .prof_last_beat_o(prof_last_beat),
      .prof_k_o        (prof_k),
      .prof_busy_o     (prof_busy),
      .hdr_accept_i    (hdr_accept),
      .hdr_prof_i      (hdr_prof),
      .st_depart_i     (st_depart),
      .st_prof_i       (st_prof),
      .tbl_req_i       (tbl_req),
      .tbl_addr_i      (tbl_addr),
      .tbl_gnt_o       (tbl_gnt),
      .tbl_data_o      (tbl_data)
  );

  rb_ldpc_out #(
      .CORES(CORES)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .oq_valid_i     (oq_valid),
      .oq_data_i      (oq_data),
      .oq_pop_o       (oq_pop),
      .res_valid_i    (res_valid),
      .res_status_i   (res_status),
      .res_rd_o       (res_rd),
      .res_beat_o     (res_beat),
      .res_data_i     (res_data),
      .res_done_o     (res_done),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tlast_o (m_axis_tlast),
      .st_depart_o    (st_depart),
      .st_prof_o      (st_prof),
      .st_err_o       (st_err),
      .st_parity_o    (st_parity),
      .st_iter_o      (st_iter),
      .idle_o         (out_idle)
  );

  rb_ldpc_reg #(
      .CORES      (CORES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_reg (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .irq_o        (irq),
      .ctrl_enable_o(ctrl_enable),
      .acc_req_o    (acc_req),
      .acc_write_o  (acc_write),
      .acc_addr_o   (acc_addr),
      .acc_wdata_o  (acc_wdata),
      .acc_done_i   (acc_done),
      .acc_rdata_i  (acc_rdata),
      .acc_err_i    (acc_err),
      .prof_busy_i  (prof_busy),
      .core_busy_i  (core_busy),
      .oq_count_i   (oq_count),
      .in_idle_i    (in_idle),
      .out_idle_i   (out_idle),
      .hdr_accept_i (hdr_accept),
      .ev_valid_i   (st_depart),
      .ev_err_i     (st_err),
      .ev_parity_i  (st_parity),
      .ev_iter_i    (st_iter)
  );

endmodule
