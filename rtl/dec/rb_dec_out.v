// Decoder message output
module rb_dec_out (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] rg_ch_enable_i,
    // hard decisions and erasures from the ACS
    input  wire         hd_we_i,
    input  wire [  5:0] hd_addr_i,
    input  wire [ 31:0] hd_data_i,
    // oldest item in flight
    input  wire         ot_valid_i,
    input  wire         ot_marker_i,
    input  wire         ot_killed_i,
    input  wire         ot_final_i,
    input  wire [  5:0] ot_ch_i,
    input  wire [  3:0] ot_tag_i,
    input  wire [  2:0] ot_k_i,
    output wire         ot_retire_o,
    output wire         ot_release_o,
    output wire         ot_release_bank_o,
    // traceback result
    input  wire         tb_full_i,
    input  wire [255:0] tb_bits_i,
    output wire         tb_take_o,
    // message beats
    output wire         dc_valid_o,
    input  wire         dc_ready_i,
    output wire         dc_first_o,
    output wire         dc_last_o,
    output wire         dc_abort_o,
    output wire         dc_killed_o,
    output wire         dc_final_o,
    output wire [  5:0] dc_ch_o,
    output wire [  3:0] dc_tag_o,
    output wire [  2:0] dc_msg_idx_o,
    output wire [  7:0] dc_byte_o,
    output wire [ 15:0] dc_hard_o,
    output wire [ 15:0] dc_kept_o,
    output wire [  5:0] dc_prev_o,
    // statistics and status
    output wire         dc_st_valid_o,
    output wire [  5:0] dc_st_ch_o,
    output wire [  3:0] dc_st_id_o,
    output wire [ 15:0] dc_st_inc_o,
    output wire [ 63:0] ot_busy_o
);

  `include "rb_defs.vh"

  localparam BEAT_W = 1 + 1 + 1 + 6 + 4 + 3 + 8 + 6 + 1;
  localparam ST_IDLE = 2'd0;
  localparam ST_BEATS = 2'd1;
  localparam ST_MARK = 2'd2;

  // message in emission
  reg     [          1:0] state_q;
  reg     [          4:0] beat_q;
  reg                     bank_q;
  reg     [        255:0] msg_q;
  reg     [          5:0] ch_q;
  reg     [          3:0] tag_q;
  reg     [          2:0] k_q;
  reg                     final_q;
  reg     [          5:0] prev_q;
  reg     [          5:0] last_bits_q  [0:RB_NUM_CH-1];
  wire                    head_chunk;
  wire                    killed_now;
  wire                    take;
  wire                    space;
  wire                    issue;
  wire                    issue_marker;
  wire                    issue_beat;
  wire    [   BEAT_W-1:0] issue_fields;
  reg                     msg_killed_q;
  wire                    msg_killed;

  // beat in the hard-decision read
  reg                     rd_valid_q;
  reg     [   BEAT_W-1:0] rd_fields_q;
  reg                     rd_killed_q;
  wire    [         31:0] hd_rdata;

  // output queue, two beats
  reg     [          1:0] oq_valid_q;
  reg     [  BEAT_W+31:0] oq_data_q    [          0:1];
  reg                     oq_rd_q;
  reg                     oq_wr_q;
  reg     [          1:0] oq_killed_q;
  wire                    oq_push;
  wire                    oq_pop;
  wire    [  BEAT_W+31:0] oq_head;
  wire    [          1:0] oq_count;
  reg                     st_valid_q;
  reg     [          5:0] st_ch_q;

  reg     [RB_NUM_CH-1:0] busy;
  integer                 c;

  // the head item is a chunk whose traceback is complete
  assign head_chunk = ot_valid_i && !ot_marker_i && tb_full_i && (state_q == ST_IDLE);
  assign killed_now = ot_killed_i || !rg_ch_enable_i[ot_ch_i];
  assign take = head_chunk;
  assign tb_take_o = take;

  // two beats of room counting the one in the read
  assign oq_count = {1'b0, oq_valid_q[0]} + {1'b0, oq_valid_q[1]};
  assign space = ({1'b0, oq_count} + {2'b00, rd_valid_q}) < 3'd2;

  // marker beats for an abort item or a discarded final chunk
  assign issue_marker = space && ((state_q == ST_MARK) ||
                        ((state_q == ST_IDLE) && ot_valid_i && ot_marker_i));
  assign issue_beat = space && (state_q == ST_BEATS);
  assign issue = issue_marker || issue_beat;
  assign issue_fields = issue_marker ?
      {1'b1, 1'b1, 1'b1, (state_q == ST_MARK) ? ch_q : ot_ch_i,
       (state_q == ST_MARK) ? tag_q : ot_tag_i, 3'd0, 8'd0, 6'd0, 1'b0} :
      {1'b0, (beat_q == 5'd0), (beat_q == 5'd31), ch_q, tag_q, k_q, msg_q[255:248],
       (beat_q == 5'd0) ? prev_q : 6'd0, final_q};

  // step through the message
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      beat_q  <= 5'd0;
      bank_q  <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (take) begin
            beat_q <= 5'd0;
            if (!killed_now) begin
              state_q <= ST_BEATS;
            end else if (ot_final_i) begin
              state_q <= ST_MARK;
            end else begin
              bank_q <= !bank_q;
            end
          end
        end
        ST_BEATS: begin
          if (issue_beat) begin
            beat_q <= beat_q + 5'd1;
            if (beat_q == 5'd31) begin
              state_q <= ST_IDLE;
              bank_q  <= !bank_q;
            end
          end
        end
        ST_MARK: begin
          if (issue_marker) begin
            state_q <= ST_IDLE;
            bank_q  <= !bank_q;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Mark the message once its channel is disabled after the liveness test. The
  // test saw the channel enabled in the take clock, so the mark starts clear.
  assign msg_killed = msg_killed_q || !rg_ch_enable_i[ch_q];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_killed_q <= 1'b0;
    end else begin
      msg_killed_q <= !take && msg_killed;
    end
  end

  // load the message and its previous six bits
  always @(posedge clk) begin
    if (take) begin
      msg_q  <= tb_bits_i;
      ch_q   <= ot_ch_i;
      tag_q  <= ot_tag_i;
      k_q    <= ot_k_i;
      final_q <= ot_final_i;
      prev_q <= (ot_k_i == 3'd0) ? 6'd0 : last_bits_q[ot_ch_i];
      last_bits_q[ot_ch_i] <= tb_bits_i[5:0];
    end else if (issue_beat) begin
      msg_q <= {msg_q[247:0], 8'd0};
    end
  end

  // retire the head item
  assign ot_retire_o = (issue_marker && (state_q == ST_IDLE)) ||
                       (take && killed_now && !ot_final_i) ||
                       (issue_marker && (state_q == ST_MARK)) ||
                       (issue_beat && (beat_q == 5'd31));
  assign ot_release_o = (take && killed_now && !ot_final_i) ||
                        (issue_marker && (state_q == ST_MARK)) ||
                        (issue_beat && (beat_q == 5'd31));
  assign ot_release_bank_o = bank_q;

  // hard decisions of the beat
  rb_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(32),
      .MACRO(1)
  ) u_hard (
      .clk        (clk),
      .ram_re_i   (issue_beat),
      .ram_raddr_i({bank_q, beat_q}),
      .ram_rdata_o(hd_rdata),
      .ram_we_i   (hd_we_i),
      .ram_waddr_i(hd_addr_i),
      .ram_wdata_i(hd_data_i)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_killed_q <= 1'b0;
    end else begin
      rd_valid_q  <= issue;
      rd_killed_q <= msg_killed;
    end
  end
  always @(posedge clk) begin
    if (issue) begin
      rd_fields_q <= issue_fields;
    end
  end

  // queue beats for the parity unit
  assign oq_push = rd_valid_q;
  assign oq_pop  = oq_valid_q[oq_rd_q] && dc_ready_i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oq_valid_q  <= 2'b00;
      oq_rd_q     <= 1'b0;
      oq_wr_q     <= 1'b0;
      oq_killed_q <= 2'b00;
    end else begin
      oq_killed_q[0] <= oq_killed_q[0] || !rg_ch_enable_i[oq_data_q[0][BEAT_W+23+:6]];
      oq_killed_q[1] <= oq_killed_q[1] || !rg_ch_enable_i[oq_data_q[1][BEAT_W+23+:6]];
      if (oq_push) begin
        oq_killed_q[oq_wr_q] <= rd_killed_q || !rg_ch_enable_i[rd_fields_q[BEAT_W-4-:6]];
      end
      if (oq_push) begin
        oq_wr_q <= !oq_wr_q;
      end
      if (oq_pop) begin
        oq_rd_q <= !oq_rd_q;
      end
      if (oq_push) begin
        oq_valid_q[oq_wr_q] <= 1'b1;
      end
      if (oq_pop) begin
        oq_valid_q[oq_rd_q] <= 1'b0;
      end
    end
  end
  always @(posedge clk) begin
    if (oq_push) begin
      oq_data_q[oq_wr_q] <= {rd_fields_q, rd_fields_q[BEAT_W-1] ? 32'd0 : hd_rdata};
    end
  end
  assign oq_head = oq_data_q[oq_rd_q];

  assign dc_valid_o = oq_valid_q[oq_rd_q];
  assign dc_abort_o = oq_head[BEAT_W+31];
  assign dc_killed_o = oq_killed_q[oq_rd_q];
  assign dc_final_o = oq_head[BEAT_W+1];
  assign dc_first_o = oq_head[BEAT_W+30];
  assign dc_last_o = oq_head[BEAT_W+29];
  assign dc_ch_o = oq_head[BEAT_W+23+:6];
  assign dc_tag_o = oq_head[BEAT_W+19+:4];
  assign dc_msg_idx_o = oq_head[BEAT_W+16+:3];
  assign dc_byte_o = oq_head[BEAT_W+8+:8];
  assign dc_prev_o = oq_head[BEAT_W+2+:6];
  assign dc_hard_o = oq_head[0+:16];
  assign dc_kept_o = oq_head[16+:16];

  // count an abort marker once it is accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= 1'b0;
      st_ch_q    <= 6'd0;
    end else begin
      st_valid_q <= oq_pop && dc_abort_o;
      if (oq_pop) begin
        st_ch_q <= dc_ch_o;
      end
    end
  end
  assign dc_st_valid_o = st_valid_q;
  assign dc_st_ch_o = st_ch_q;
  assign dc_st_id_o = RB_ST_ABORTED;
  assign dc_st_inc_o = 16'd1;

  // channels with a beat still queued
  always @(*) begin
    for (c = 0; c < RB_NUM_CH; c = c + 1) begin
      busy[c] = (oq_valid_q[0] && (oq_data_q[0][BEAT_W+23+:6] == c[5:0])) ||
                (oq_valid_q[1] && (oq_data_q[1][BEAT_W+23+:6] == c[5:0])) ||
                (rd_valid_q && (rd_fields_q[BEAT_W-4-:6] == c[5:0])) ||
                ((state_q != ST_IDLE) && (ch_q == c[5:0]));
    end
  end
  assign ot_busy_o = busy;

endmodule
