// LDPC pool output
module rb_ldpc_out #(
    parameter CORES = 2
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // order queue head
    input  wire                 oq_valid_i,
    input  wire [         50:0] oq_data_i,
    output wire                 oq_pop_o,
    // core results
    input  wire [    CORES-1:0] res_valid_i,
    input  wire [ CORES*20-1:0] res_status_i,
    output wire [    CORES-1:0] res_rd_o,
    output wire [          3:0] res_beat_o,
    input  wire [CORES*128-1:0] res_data_i,
    output wire [    CORES-1:0] res_done_o,
    // output stream
    output wire                 m_axis_tvalid_o,
    input  wire                 m_axis_tready_i,
    output wire [        127:0] m_axis_tdata_o,
    output wire                 m_axis_tlast_o,
    // status beats leaving
    output wire                 st_depart_o,
    output wire [          2:0] st_prof_o,
    output wire [          2:0] st_err_o,
    output wire                 st_parity_o,
    output wire [          5:0] st_iter_o,
    output wire                 idle_o
);

  `include "rb_ldpc_defs.vh"

  // A beat is issued without looking at m_axis_tready, so the buffer counts the beat in flight
  // from the core as taken.
  localparam BUFFER_DEPTH = 4;
  localparam BUFFER_W = LDPC_BEAT_W + 2;
  localparam BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam TAIL_W = 7;

  // order queue head
  wire [31:0] head_tag = oq_data_i[LDPC_OQ_TAG_LSB+:32];
  wire [LDPC_PROF_W-1:0] head_prof = oq_data_i[LDPC_OQ_PROF_LSB+:LDPC_PROF_W];
  wire [LDPC_CORE_W-1:0] head_core = oq_data_i[LDPC_OQ_CORE_LSB+:LDPC_CORE_W];
  wire [LDPC_ERR_W-1:0] head_err = oq_data_i[LDPC_OQ_ERR_LSB+:LDPC_ERR_W];
  wire [LDPC_K_W-1:0] head_k = oq_data_i[LDPC_OQ_K_LSB+:LDPC_K_W];
  wire [ LDPC_OUT_BEAT_W-1:0] head_beats = head_k[LDPC_K_W-1:7] + {{(LDPC_OUT_BEAT_W - 1) {1'b0}}, |head_k[6:0]};
  wire [LDPC_RES_W-1:0] head_res;
  wire [CORES-1:0] head_sel;
  wire head_table_err = head_res[LDPC_RES_TABLE_ERR];

  reg sending_q;
  reg [LDPC_CORE_W-1:0] core_q;
  reg [LDPC_OUT_BEAT_W-1:0] beat_q;
  reg [LDPC_OUT_BEAT_W-1:0] last_beat_q;
  reg [TAIL_W-1:0] tail_q;

  reg stage_valid_q;
  reg stage_status_q;
  reg stage_last_q;
  reg [LDPC_CORE_W-1:0] stage_core_q;
  reg [TAIL_W-1:0] stage_tail_q;
  reg [LDPC_BEAT_W-1:0] stage_data_q;

  wire [BUFFER_COUNT_W-1:0] buffer_count;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire buffer_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire buffer_valid;
  wire [BUFFER_W-1:0] buffer_data;

  wire room = {1'b0, buffer_count} + {{BUFFER_COUNT_W{1'b0}}, stage_valid_q} < BUFFER_DEPTH;
  wire head_ready = head_err != LDPC_ERR_NONE || |(res_valid_i & head_sel);
  wire issue_status = !sending_q && oq_valid_i && room && head_ready;
  wire issue_beat = sending_q && room;
  wire status_alone = head_err != LDPC_ERR_NONE || head_table_err;
  wire last_read = beat_q == last_beat_q;

  // Release the core with its last read, whose data it still delivers in the next clock, so that
  // its next codeword can follow at once.
  wire release_table = issue_status && head_err == LDPC_ERR_NONE && head_table_err;
  wire release_core = release_table || (issue_beat && last_read);
  wire [LDPC_CORE_W-1:0] release_id = issue_beat ? core_q : head_core;

  // status beat
  reg [LDPC_BEAT_W-1:0] status_beat;

  always @(*) begin
    status_beat = {LDPC_BEAT_W{1'b0}};
    status_beat[LDPC_ST_TAG_LSB+:32] = head_tag;
    status_beat[LDPC_ST_PROF_LSB+:LDPC_PROF_W] = head_prof;
    if (head_err != LDPC_ERR_NONE) begin
      status_beat[LDPC_ST_ERR_LSB+:LDPC_ERR_W] = head_err;
    end else if (head_table_err) begin
      status_beat[LDPC_ST_CORE_LSB+:LDPC_CORE_W] = head_core;
      status_beat[LDPC_ST_ERR_LSB+:LDPC_ERR_W]   = LDPC_ERR_TABLE;
    end else begin
      status_beat[LDPC_ST_CORE_LSB+:LDPC_CORE_W] = head_core;
      status_beat[LDPC_ST_PARITY] = head_res[LDPC_RES_PARITY];
      status_beat[LDPC_ST_ITER_LSB+:LDPC_ITER_W] = head_res[LDPC_RES_ITER_LSB+:LDPC_ITER_W];
      status_beat[LDPC_ST_FLIP_LSB+:LDPC_FLIP_W] = head_res[LDPC_RES_FLIP_LSB+:LDPC_FLIP_W];
      status_beat[LDPC_ST_K_LSB+:LDPC_K_W] = head_k;
    end
  end

  // issue one beat a clock: the status, then the information reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q      <= 1'b0;
      core_q         <= {LDPC_CORE_W{1'b0}};
      beat_q         <= {LDPC_OUT_BEAT_W{1'b0}};
      last_beat_q    <= {LDPC_OUT_BEAT_W{1'b0}};
      tail_q         <= {TAIL_W{1'b0}};
      stage_valid_q  <= 1'b0;
      stage_status_q <= 1'b0;
      stage_last_q   <= 1'b0;
      stage_core_q   <= {LDPC_CORE_W{1'b0}};
      stage_tail_q   <= {TAIL_W{1'b0}};
    end else begin
      stage_valid_q <= issue_status || issue_beat;
      if (issue_status) begin
        stage_status_q <= 1'b1;
        stage_last_q   <= status_alone;
        stage_core_q   <= head_core;
        if (!status_alone) begin
          sending_q   <= 1'b1;
          core_q      <= head_core;
          beat_q      <= {LDPC_OUT_BEAT_W{1'b0}};
          last_beat_q <= head_beats - 1'b1;
          tail_q      <= head_k[TAIL_W-1:0];
        end
      end
      if (issue_beat) begin
        stage_status_q <= 1'b0;
        stage_last_q   <= last_read;
        stage_core_q   <= core_q;
        stage_tail_q   <= last_read ? tail_q : {TAIL_W{1'b0}};
        beat_q         <= beat_q + 1'b1;
        if (last_read) begin
          sending_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue_status) begin
      stage_data_q <= status_beat;
    end
  end

  // core selection, reads and releases
  wire [LDPC_RES_W-1:0] res_any[0:CORES];
  wire [LDPC_BEAT_W-1:0] data_any[0:CORES];
  wire [LDPC_BEAT_W-1:0] stage_read = data_any[CORES];

  assign res_any[0]  = {LDPC_RES_W{1'b0}};
  assign data_any[0] = {LDPC_BEAT_W{1'b0}};
  assign head_res    = res_any[CORES];

  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : g_core
      localparam [LDPC_CORE_W-1:0] CORE_ID = c;

      assign head_sel[c] = head_core == CORE_ID;
      assign res_any[c+1]  = res_any[c] | (head_sel[c] ? res_status_i[c*LDPC_RES_W+:LDPC_RES_W] : {LDPC_RES_W{1'b0}});
      assign data_any[c+1] = data_any[c] |
          (stage_core_q == CORE_ID ? res_data_i[c*LDPC_BEAT_W+:LDPC_BEAT_W] : {LDPC_BEAT_W{1'b0}});
      assign res_rd_o[c] = issue_beat && core_q == CORE_ID;
      assign res_done_o[c] = release_core && release_id == CORE_ID;
    end
  endgenerate

  // Bits at k and above are cleared here, whatever the core leaves in them.
  wire [LDPC_BEAT_W-1:0] tail_mask = (stage_tail_q == {TAIL_W{1'b0}}) ? {LDPC_BEAT_W{1'b1}} :
      ~({LDPC_BEAT_W{1'b1}} << stage_tail_q);
  wire [LDPC_BEAT_W-1:0] read_data = stage_read & tail_mask;
  wire [LDPC_BEAT_W-1:0] stage_beat = stage_status_q ? stage_data_q : read_data;

  wire depart = buffer_valid && m_axis_tready_i;

  rb_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (stage_valid_q),
      .push_data_i({stage_status_q, stage_last_q, stage_beat}),
      .pop_i      (depart),
      .valid_o    (buffer_valid),
      .full_o     (buffer_full),
      .data_o     (buffer_data),
      .count_o    (buffer_count)
  );

  wire                   buffer_status = buffer_data[BUFFER_W-1];
  wire [LDPC_BEAT_W-1:0] buffer_beat = buffer_data[LDPC_BEAT_W-1:0];

  assign oq_pop_o        = (issue_status && status_alone) || (issue_beat && last_read);
  assign res_beat_o      = beat_q;
  assign m_axis_tvalid_o = buffer_valid;
  assign m_axis_tdata_o  = buffer_beat;
  assign m_axis_tlast_o  = buffer_data[LDPC_BEAT_W];

  assign st_depart_o     = depart && buffer_status;
  assign st_prof_o       = buffer_beat[LDPC_ST_PROF_LSB+:LDPC_PROF_W];
  assign st_err_o        = buffer_beat[LDPC_ST_ERR_LSB+:LDPC_ERR_W];
  assign st_parity_o     = buffer_beat[LDPC_ST_PARITY];
  assign st_iter_o       = buffer_beat[LDPC_ST_ITER_LSB+:LDPC_ITER_W];
  assign idle_o          = !sending_q && !stage_valid_q && !buffer_valid;

endmodule
