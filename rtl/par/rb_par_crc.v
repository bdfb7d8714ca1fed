// Programmable CRC engine
module rb_par_crc (
    input  wire        clk,
    input  wire        rst_n,
    // settings, sampled with the first byte of a message
    input  wire [31:0] cfg_poly_i,
    input  wire [ 5:0] cfg_degree_i,
    input  wire        cfg_reflect_i,
    input  wire [31:0] cfg_init_i,
    input  wire [31:0] cfg_xorout_i,
    // message bytes, first message bit in bit 7
    input  wire        in_valid_i,
    input  wire        in_first_i,
    input  wire        in_last_i,
    input  wire [ 7:0] in_byte_i,
    // check result
    output wire        crc_valid_o,
    output wire [31:0] crc_value_o,
    output wire        crc_ok_o
);

  localparam REG_W = 32;
  localparam DEG_W = 6;
  localparam GROUP_W = 8;
  localparam INDEX_W = 5;
  localparam SHIFT_W = 3;
  localparam COVER_W = 8;
  localparam FOLDS = GROUP_W;

  // carry-less product of an overflow byte and the left-justified generator
  function [REG_W+GROUP_W-1:0] clmul;
    input [GROUP_W-1:0] carry;
    input [REG_W-1:0] poly;
    integer i;
    begin
      clmul = {(REG_W + GROUP_W) {1'b0}};
      for (i = 0; i < GROUP_W; i = i + 1) begin
        clmul = clmul ^ (({{GROUP_W{1'b0}}, poly} << i) & {(REG_W + GROUP_W) {carry[i]}});
      end
    end
  endfunction

  function [GROUP_W-1:0] reverse_byte;
    input [GROUP_W-1:0] value;
    integer i;
    begin
      reverse_byte = {GROUP_W{1'b0}};
      for (i = 0; i < GROUP_W; i = i + 1) begin
        reverse_byte[i] = value[GROUP_W-1-i];
      end
    end
  endfunction

  function [REG_W-1:0] reverse_word;
    input [REG_W-1:0] value;
    integer i;
    begin
      reverse_word = {REG_W{1'b0}};
      for (i = 0; i < REG_W; i = i + 1) begin
        reverse_word[i] = value[REG_W-1-i];
      end
    end
  endfunction

  // input stage
  reg               in_valid_q;
  reg               in_first_q;
  reg               in_last_q;
  reg [GROUP_W-1:0] in_byte_q;
  reg [INDEX_W-1:0] in_index_q;
  reg [  REG_W-1:0] in_poly_q;
  reg [  DEG_W-1:0] in_degree_q;
  reg               in_reflect_q;
  reg [  REG_W-1:0] in_init_q;
  reg [  REG_W-1:0] in_xorout_q;

  // sample the settings with the first byte
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_index_q <= {INDEX_W{1'b0}};
    end else begin
      in_valid_q <= in_valid_i;
      if (in_valid_i) begin
        in_first_q <= in_first_i;
        in_last_q  <= in_last_i;
        in_index_q <= in_first_i ? {INDEX_W{1'b0}} : in_index_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid_i) begin
      in_byte_q <= in_byte_i;
    end
    if (in_valid_i && in_first_i) begin
      in_poly_q    <= cfg_poly_i;
      in_degree_q  <= cfg_degree_i;
      in_reflect_q <= cfg_reflect_i;
      in_init_q    <= cfg_init_i;
      in_xorout_q  <= cfg_xorout_i;
    end
  end

  // left-justify the register so that every degree folds alike
  wire [DEG_W-1:0] justify = REG_W - in_degree_q;
  wire [REG_W-1:0] poly_left = in_poly_q << justify;
  wire [REG_W-1:0] init_left = in_init_q << justify;
  wire [REG_W-1:0] degree_mask = {REG_W{1'b1}} >> justify;

  // count whole and partial groups, with 256 - d in eight bits
  wire [COVER_W-1:0] cover_bits = {COVER_W{1'b0}} - {{(COVER_W - DEG_W) {1'b0}}, in_degree_q};
  wire [INDEX_W-1:0] whole_groups = cover_bits[COVER_W-1:SHIFT_W];
  wire [SHIFT_W-1:0] partial_bits = cover_bits[SHIFT_W-1:0];
  wire step_whole = in_index_q < whole_groups;
  wire step_partial = (in_index_q == whole_groups) && (partial_bits != 0);
  wire [SHIFT_W-1:0] step_short = step_partial ? {SHIFT_W{1'b0}} - partial_bits : {SHIFT_W{1'b0}};

  // order the group's bits as they enter the register, first one in the MSB
  wire [GROUP_W-1:0] group_mask = {GROUP_W{1'b1}} >> step_short;
  wire [GROUP_W-1:0] group_reversed = reverse_byte(in_byte_q) & group_mask;
  wire [GROUP_W-1:0] group_bits = in_reflect_q ? group_reversed : in_byte_q >> step_short;

  // fold stage
  reg fold_valid_q;
  reg fold_first_q;
  reg fold_last_q;
  reg fold_step_q;
  reg [SHIFT_W-1:0] fold_short_q;
  reg [GROUP_W-1:0] fold_bits_q;
  reg [GROUP_W-1:0] fold_byte_q;
  reg [REG_W-1:0] fold_poly_q;
  reg [REG_W-1:0] fold_init_q;
  reg [DEG_W-1:0] fold_justify_q;
  reg fold_reflect_q;
  reg [REG_W-1:0] fold_xorout_q;
  reg [REG_W-1:0] fold_mask_q;
  reg [REG_W-1:0] crc_q;
  reg [REG_W-1:0] tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid_q <= 1'b0;
      fold_first_q <= 1'b0;
      fold_last_q  <= 1'b0;
      fold_step_q  <= 1'b0;
    end else begin
      fold_valid_q <= in_valid_q;
      if (in_valid_q) begin
        fold_first_q <= in_first_q;
        fold_last_q  <= in_last_q;
        fold_step_q  <= step_whole || step_partial;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid_q) begin
      fold_short_q <= step_short;
      fold_bits_q  <= group_bits;
      fold_byte_q  <= in_byte_q;
    end
    if (in_valid_q && in_first_q) begin
      fold_poly_q    <= poly_left;
      fold_init_q    <= init_left;
      fold_justify_q <= justify;
      fold_reflect_q <= in_reflect_q;
      fold_xorout_q  <= in_xorout_q & degree_mask;
      fold_mask_q    <= degree_mask;
    end
  end

  // Shift the register by the group width. The bits that leave the top (C1 in the
  // Repeated Multiplication Reduction section of "Flexible Hardware Reduction for
  // Elliptic Curve Cryptography in GF(2^m)") come back as C1 times the generator.
  // A generator with terms close to x^d overflows again, so the multiplication is
  // repeated once per overflow bit, which always clears the overflow.
  wire [        REG_W-1:0] crc_base = fold_first_q ? fold_init_q : crc_q;
  wire [REG_W+GROUP_W-1:0] crc_shifted = {crc_base, {GROUP_W{1'b0}}} >> fold_short_q;
  wire [      GROUP_W-1:0] overflow = crc_shifted[REG_W+GROUP_W-1:REG_W] ^ fold_bits_q;

  wire [      GROUP_W-1:0] fold_carry                                                  [0:FOLDS];
  wire [        REG_W-1:0] fold_sum                                                    [0:FOLDS];

  assign fold_carry[0] = overflow;
  assign fold_sum[0]   = crc_shifted[REG_W-1:0];

  genvar k;
  generate
    for (k = 0; k < FOLDS; k = k + 1) begin : g_fold
      wire [REG_W+GROUP_W-1:0] product = clmul(fold_carry[k], fold_poly_q);
      assign fold_carry[k+1] = product[REG_W+GROUP_W-1:REG_W];
      assign fold_sum[k+1]   = fold_sum[k] ^ product[REG_W-1:0];
    end
  endgenerate

  // advance the register and keep the last four bytes for the compare
  always @(posedge clk) begin
    if (fold_valid_q && fold_step_q) begin
      crc_q <= fold_sum[FOLDS];
    end
    if (fold_valid_q) begin
      tail_q <= {tail_q[REG_W-GROUP_W-1:0], fold_byte_q};
    end
  end

  // final value stage
  reg             final_valid_q;
  reg [DEG_W-1:0] final_justify_q;
  reg             final_reflect_q;
  reg [REG_W-1:0] final_xorout_q;
  reg [REG_W-1:0] final_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= fold_valid_q && fold_last_q;
    end
  end

  always @(posedge clk) begin
    if (fold_valid_q && fold_last_q) begin
      final_justify_q <= fold_justify_q;
      final_reflect_q <= fold_reflect_q;
      final_xorout_q  <= fold_xorout_q;
      final_mask_q    <= fold_mask_q;
    end
  end

  // Reversing all 32 bits of the left-justified register reverses the CRC over d
  // bits and lands it right-justified, so only the plain case needs a shift.
  wire [REG_W-1:0] final_value = (final_reflect_q ? reverse_word(
      crc_q
  ) : crc_q >> final_justify_q) ^ final_xorout_q;

  // compare stage
  reg check_valid_q;
  reg [REG_W-1:0] check_value_q;
  reg [REG_W-1:0] check_field_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= final_valid_q;
    end
  end

  always @(posedge clk) begin
    if (final_valid_q) begin
      check_value_q <= final_value;
      check_field_q <= tail_q & final_mask_q;
    end
  end

  // result
  reg             out_valid_q;
  reg [REG_W-1:0] out_value_q;
  reg             out_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= check_valid_q;
    end
  end

  always @(posedge clk) begin
    if (check_valid_q) begin
      out_value_q <= check_value_q;
      out_ok_q    <= check_value_q == check_field_q;
    end
  end

  assign crc_valid_o = out_valid_q;
  assign crc_value_o = out_value_q;
  assign crc_ok_o    = out_ok_q;

endmodule
