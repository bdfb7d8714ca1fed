// Header and soft path boundary monitor
module rb_lane_hdr_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        sp_wr_valid_o,
    input logic [ 4:0] sp_wr_ch_o,
    input logic [ 7:0] sp_wr_addr_o,
    input logic [31:0] sp_wr_data_o,
    input logic        sp_tk_valid_o,
    input logic [ 4:0] sp_tk_ch_o,
    input logic [ 3:0] sp_tk_tag_o,
    input logic        sp_tk_final_o,
    input logic        sp_bd_valid_o,
    input logic [ 4:0] sp_bd_ch_o,
    input logic [ 3:0] sp_bd_tag_o,
    input logic [10:0] sp_bd_start_o,
    input logic [ 2:0] sp_bd_count_o,
    input logic        sp_ab_valid_o,
    input logic [ 4:0] sp_ab_ch_o,
    input logic [ 3:0] sp_ab_tag_o,
    input logic [10:0] sp_ab_resume_o,
    input logic        dc_free_valid_i,
    input logic [ 4:0] dc_free_ch_i,
    input logic [10:0] dc_free_ptr_i,
    input logic        sp_bi_valid_o,
    input logic [ 4:0] sp_bi_ch_o,
    input logic [ 3:0] sp_bi_tag_o,
    input logic [63:0] sp_bi_time_o,
    input logic [15:0] sp_bi_freq_o,
    input logic [15:0] sp_bi_snr_o,
    input logic        sp_bi_lock_o,
    input logic        sp_bi_spare_o,
    input logic [ 1:0] sp_bi_rate_o,
    input logic [ 2:0] sp_bi_count_o,
    input logic [15:0] sp_bi_bseq_o,
    input logic        sp_st_valid_o,
    input logic [ 5:0] sp_st_ch_o,
    input logic [ 3:0] sp_st_id_o,
    input logic [15:0] sp_st_inc_o,
    input logic        sp_hdr_err_o,
    input logic        sp_overflow_o
);

  int     wr_fd;
  int     buf_fd;
  int     bi_fd;
  int     st_fd;
  longint clock;
  bit     started;

  initial begin
    string dir;
    clock = 0;
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    wr_fd  = $fopen({dir, "/wr.txt"}, "w");
    buf_fd = $fopen({dir, "/sp_buf.txt"}, "w");
    bi_fd  = $fopen({dir, "/bi.txt"}, "w");
    st_fd  = $fopen({dir, "/sp_st.txt"}, "w");
    if (wr_fd == 0 || buf_fd == 0 || bi_fd == 0 || st_fd == 0) begin
      $fatal(1, "lane monitor: cannot write to %s", dir);
    end
  end

  always @(posedge clk) clock <= clock + 1;

  // Log every valid from the first clock of the first reset on, during a reset included,
  // because no boundary may carry an item the model does not predict. An X valid is logged too
  // and fails the comparison.
  always @(posedge clk) if (!rst_n) started <= 1'b1;

  // soft words written to the buffer
  always @(posedge clk) begin
    if (started && (sp_wr_valid_o) !== 1'b0) begin
      $fwrite(wr_fd, "%0d %0d %0d %08h\n", clock, sp_wr_ch_o, sp_wr_addr_o, sp_wr_data_o);
    end
  end

  // descriptors, tickets, aborts and free pointers
  always @(posedge clk) begin
    if (started && (sp_bd_valid_o) !== 1'b0) begin
      $fwrite(buf_fd, "%0d bd %0d %0d %0d %0d\n", clock, sp_bd_ch_o, sp_bd_tag_o, sp_bd_start_o,
              sp_bd_count_o);
    end
    if (started && (sp_tk_valid_o) !== 1'b0) begin
      $fwrite(buf_fd, "%0d tk %0d %0d %0d\n", clock, sp_tk_ch_o, sp_tk_tag_o, sp_tk_final_o);
    end
    if (started && (sp_ab_valid_o) !== 1'b0) begin
      $fwrite(buf_fd, "%0d ab %0d %0d %0d\n", clock, sp_ab_ch_o, sp_ab_tag_o, sp_ab_resume_o);
    end
    if (started && (dc_free_valid_i) !== 1'b0) begin
      $fwrite(buf_fd, "%0d free %0d %0d\n", clock, dc_free_ch_i, dc_free_ptr_i);
    end
  end

  // header results and burst information
  always @(posedge clk) begin
    if (started && (sp_bi_valid_o) !== 1'b0) begin
      $fwrite(bi_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", clock, sp_bi_ch_o,
              sp_bi_tag_o, sp_bi_time_o, $signed(sp_bi_freq_o), $signed(sp_bi_snr_o), sp_bi_lock_o,
              sp_bi_spare_o, sp_bi_rate_o, sp_bi_count_o, sp_bi_bseq_o);
    end
  end

  // statistics events and interrupt causes
  always @(posedge clk) begin
    if (started && (sp_st_valid_o) !== 1'b0) begin
      $fwrite(st_fd, "%0d st %0d %0d %0d\n", clock, sp_st_ch_o, sp_st_id_o, sp_st_inc_o);
    end
    if (started && (sp_hdr_err_o) !== 1'b0) $fwrite(st_fd, "%0d hdr_err\n", clock);
    if (started && (sp_overflow_o) !== 1'b0) $fwrite(st_fd, "%0d overflow\n", clock);
  end

  final begin
    $fclose(wr_fd);
    $fclose(buf_fd);
    $fclose(bi_fd);
    $fclose(st_fd);
  end

endmodule
