// Decoder core final decisions
module rb_ldpc_core_final (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         fi_start_i,
    input  wire [  6:0] fi_z_i,
    input  wire [  5:0] fi_kb_i,
    input  wire [ 63:0] fi_mask_i,
    input  wire         fi_valid_i,
    input  wire [  4:0] fi_col_i,
    input  wire [511:0] fi_post_i,
    input  wire [ 63:0] fi_insign_i,
    output wire         fi_ob_we_o,
    output wire [  3:0] fi_ob_beat_o,
    output wire [127:0] fi_ob_data_o,
    output wire [ 11:0] fi_flips_o,
    input  wire         fi_sy_valid_i,
    input  wire [  4:0] fi_sy_col_i,
    input  wire [  5:0] fi_sy_shift_i,
    input  wire         fi_sy_first_i,
    input  wire         fi_sy_last_i,
    output wire         fi_parity_o,
    output wire         fi_idle_o
);

  `include "rb_ldpc_defs.vh"

  localparam LANES = LDPC_ZMAX;
  localparam PACK_W = LDPC_BEAT_W + LDPC_ZMAX;
  localparam FILL_W = 8;
  localparam COUNT_W = 7;
  localparam [FILL_W-1:0] BEAT_BITS = LDPC_BEAT_W;

  // decisions of the codeword
  reg  [          LANES-1:0] decision_q [0:LDPC_NB_MAX-1];

  // column pipeline
  reg                        f2_valid_q;
  reg  [     LDPC_COL_W-1:0] f2_col_q;
  reg  [          LANES-1:0] f2_hard_q;
  reg  [          LANES-1:0] f2_flip_q;
  reg                        f3_valid_q;
  reg  [        COUNT_W-1:0] f3_count_q;
  reg  [    LDPC_FLIP_W-1:0] flips_q;

  // information packing
  reg  [         PACK_W-1:0] pack_q;
  reg  [         FILL_W-1:0] fill_q;
  reg  [LDPC_OUT_BEAT_W-1:0] beat_q;
  reg                        tail_q;
  reg                        ob_we_q;
  reg  [LDPC_OUT_BEAT_W-1:0] ob_beat_q;
  reg  [    LDPC_BEAT_W-1:0] ob_data_q;

  // syndrome pipeline
  reg                        s1_valid_q;
  reg                        s1_first_q;
  reg                        s1_last_q;
  reg                        s2_valid_q;
  reg                        s2_first_q;
  reg                        s2_last_q;
  reg  [          LANES-1:0] check_q;
  reg                        fail_q;

  // hard decisions and flips of a column
  wire [          LANES-1:0] hard;
  genvar r;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_lane
      assign hard[r] = fi_post_i[r*LDPC_LLR_W+LDPC_LLR_W-1] && fi_mask_i[r];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      f2_valid_q <= fi_valid_i;
      f3_valid_q <= f2_valid_q;
    end
  end

  always @(posedge clk) begin
    f2_col_q  <= fi_col_i;
    f2_hard_q <= hard;
    f2_flip_q <= (hard ^ fi_insign_i) & fi_mask_i;
  end

  // count the flips of the column, eight lanes at a time
  localparam GROUPS = LANES / 8;
  localparam GROUP_W = 4;
  integer g;
  integer b;
  reg [GROUP_W-1:0] group_count[0:GROUPS-1];
  reg [COUNT_W-1:0] column_count;
  always @(*) begin
    column_count = {COUNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_count[g] = {GROUP_W{1'b0}};
      for (b = 0; b < 8; b = b + 1) begin
        group_count[g] = group_count[g] + {{(GROUP_W - 1) {1'b0}}, f2_flip_q[g*8+b]};
      end
      column_count = column_count + {{(COUNT_W - GROUP_W) {1'b0}}, group_count[g]};
    end
  end

  always @(posedge clk) begin
    f3_count_q <= column_count;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flips_q <= {LDPC_FLIP_W{1'b0}};
    end else if (fi_start_i) begin
      flips_q <= {LDPC_FLIP_W{1'b0}};
    end else if (f3_valid_q) begin
      flips_q <= flips_q + {{(LDPC_FLIP_W - COUNT_W) {1'b0}}, f3_count_q};
    end
  end

  // keep the decisions for the syndrome
  always @(posedge clk) begin
    if (f2_valid_q) begin
      decision_q[f2_col_q] <= f2_hard_q;
    end
  end

  // Pack the information columns into beats. A column adds at most 64 bits, so it completes
  // at most one beat, and the partial beat after the last column leaves in the next clock.
  wire f2_info = {1'b0, f2_col_q} < fi_kb_i;
  wire f2_info_end = ({1'b0, f2_col_q} + 1'b1) == fi_kb_i;
  wire [PACK_W-1:0] pack_sum = pack_q | ({{LDPC_BEAT_W{1'b0}}, f2_hard_q} << fill_q);
  wire [FILL_W-1:0] fill_sum = fill_q + {1'b0, fi_z_i};
  wire beat_full = fill_sum >= BEAT_BITS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q  <= {FILL_W{1'b0}};
      beat_q  <= {LDPC_OUT_BEAT_W{1'b0}};
      tail_q  <= 1'b0;
      ob_we_q <= 1'b0;
    end else if (fi_start_i) begin
      fill_q  <= {FILL_W{1'b0}};
      beat_q  <= {LDPC_OUT_BEAT_W{1'b0}};
      tail_q  <= 1'b0;
      ob_we_q <= 1'b0;
    end else begin
      ob_we_q <= 1'b0;
      tail_q  <= 1'b0;
      if (f2_valid_q && f2_info) begin
        tail_q <= f2_info_end;
        if (beat_full) begin
          fill_q  <= fill_sum - BEAT_BITS;
          beat_q  <= beat_q + 1'b1;
          ob_we_q <= 1'b1;
        end else begin
          fill_q <= fill_sum;
        end
      end else if (tail_q && (fill_q != 0)) begin
        fill_q  <= {FILL_W{1'b0}};
        beat_q  <= beat_q + 1'b1;
        ob_we_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fi_start_i) begin
      pack_q <= {PACK_W{1'b0}};
    end else if (f2_valid_q && f2_info) begin
      pack_q <= beat_full ? (pack_sum >> LDPC_BEAT_W) : pack_sum;
    end
    ob_beat_q <= beat_q;
    ob_data_q <= (f2_valid_q && f2_info) ? pack_sum[LDPC_BEAT_W-1:0] : pack_q[LDPC_BEAT_W-1:0];
  end

  // rotate the decisions of a block
  wire [LANES-1:0] check_rot;
  wire [LDPC_Z_W-1:0] up = fi_z_i - {1'b0, fi_sy_shift_i};

  rb_ldpc_shift #(
      .ELEM_W(1)
  ) u_rotate (
      .clk      (clk),
      .sh_data_i(decision_q[fi_sy_col_i]),
      .sh_mask_i(fi_mask_i),
      .sh_down_i(fi_sy_shift_i),
      .sh_up_i  (up),
      .sh_data_o(check_rot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= fi_sy_valid_i;
      s2_valid_q <= s1_valid_q;
    end
  end

  always @(posedge clk) begin
    s1_first_q <= fi_sy_first_i;
    s1_last_q  <= fi_sy_last_i;
    s2_first_q <= s1_first_q;
    s2_last_q  <= s1_last_q;
  end

  // accumulate the checks of a layer
  wire [LANES-1:0] check_sum = (s2_first_q ? {LANES{1'b0}} : check_q) ^ check_rot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= {LANES{1'b0}};
      fail_q  <= 1'b0;
    end else if (fi_start_i) begin
      check_q <= {LANES{1'b0}};
      fail_q  <= 1'b0;
    end else if (s2_valid_q) begin
      check_q <= check_sum;
      if (s2_last_q && (check_sum != 0)) begin
        fail_q <= 1'b1;
      end
    end
  end

  assign fi_ob_we_o = ob_we_q;
  assign fi_ob_beat_o = ob_beat_q;
  assign fi_ob_data_o = ob_data_q;
  assign fi_flips_o = flips_q;
  assign fi_parity_o = !fail_q;
  assign fi_idle_o    = !fi_valid_i && !f2_valid_q && !f3_valid_q && !tail_q && !ob_we_q &&
      !fi_sy_valid_i && !s1_valid_q && !s2_valid_q;

endmodule
