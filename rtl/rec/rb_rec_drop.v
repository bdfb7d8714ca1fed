// Dropped and aborted burst counting
module rb_rec_drop #(
    parameter CHANNELS = 64,
    parameter CH_W = 6,
    parameter PEND_W = 2,
    parameter ST_ID_W = 4,
    parameter ST_INC_W = 16,
    parameter [ST_ID_W-1:0] ST_DROPPED = 4'd6,
    parameter [ST_ID_W-1:0] ST_ABORTED = 4'd7
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [CHANNELS*PEND_W-1:0] drop_add_i,
    input  wire [CHANNELS*PEND_W-1:0] abort_add_i,
    output wire                       st_valid_o,
    output wire [           CH_W-1:0] st_ch_o,
    output wire [        ST_ID_W-1:0] st_id_o,
    output wire [       ST_INC_W-1:0] st_inc_o,
    output wire                       drop_o,
    output wire [       CHANNELS-1:0] pending_o
);

  reg [CHANNELS*PEND_W-1:0] drop_pending_q;
  reg [CHANNELS*PEND_W-1:0] abort_pending_q;
  reg [CHANNELS-1:0] nonzero;
  reg [CH_W-1:0] pick_ch;
  reg pick_valid;
  wire pick_drop = |drop_pending_q[pick_ch*PEND_W+:PEND_W];
  reg [CHANNELS*PEND_W-1:0] drop_pending_next;
  reg [CHANNELS*PEND_W-1:0] abort_pending_next;
  reg st_valid_q;
  reg st_drop_q;
  reg [CH_W-1:0] st_ch_q;
  reg [PEND_W-1:0] st_count_q;
  integer c;

  // pick the lowest channel with counts waiting
  always @(*) begin
    pick_valid = 1'b0;
    pick_ch = {CH_W{1'b0}};
    for (c = CHANNELS - 1; c >= 0; c = c - 1) begin
      nonzero[c] = (|drop_pending_q[c*PEND_W+:PEND_W]) || (|abort_pending_q[c*PEND_W+:PEND_W]);
      if (nonzero[c]) begin
        pick_valid = 1'b1;
        pick_ch = c[CH_W-1:0];
      end
    end
  end

  // hand out the picked channel's dropped count first, then its aborted count, and add new ones
  always @(*) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      drop_pending_next[c*PEND_W+:PEND_W] = drop_pending_q[c*PEND_W+:PEND_W] +
          drop_add_i[c*PEND_W+:PEND_W];
      abort_pending_next[c*PEND_W+:PEND_W] = abort_pending_q[c*PEND_W+:PEND_W] +
          abort_add_i[c*PEND_W+:PEND_W];
      if (pick_valid && (pick_ch == c[CH_W-1:0])) begin
        if (pick_drop) begin
          drop_pending_next[c*PEND_W+:PEND_W] = drop_add_i[c*PEND_W+:PEND_W];
        end else begin
          abort_pending_next[c*PEND_W+:PEND_W] = abort_add_i[c*PEND_W+:PEND_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending_q  <= {(CHANNELS * PEND_W) {1'b0}};
      abort_pending_q <= {(CHANNELS * PEND_W) {1'b0}};
      st_valid_q      <= 1'b0;
      st_drop_q       <= 1'b0;
      st_ch_q         <= {CH_W{1'b0}};
      st_count_q      <= {PEND_W{1'b0}};
    end else begin
      drop_pending_q  <= drop_pending_next;
      abort_pending_q <= abort_pending_next;
      st_valid_q      <= pick_valid;
      if (pick_valid) begin
        st_drop_q <= pick_drop;
        st_ch_q <= pick_ch;
        st_count_q <= pick_drop ? drop_pending_q[pick_ch*PEND_W+:PEND_W] :
            abort_pending_q[pick_ch*PEND_W+:PEND_W];
      end
    end
  end

  assign st_valid_o = st_valid_q;
  assign st_ch_o    = st_ch_q;
  assign st_id_o    = st_drop_q ? ST_DROPPED : ST_ABORTED;
  assign st_inc_o   = {{(ST_INC_W - PEND_W) {1'b0}}, st_count_q};
  assign drop_o     = st_valid_q && st_drop_q;
  assign pending_o  = nonzero;

endmodule
