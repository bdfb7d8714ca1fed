// Anti-alias filter in its register environment
module rb_mut_aaf_env (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  31:0] enable_d,
    input  wire [  31:0] start_d,
    input  wire [  63:0] rg_ch_epoch_i,
    input  wire [1023:0] rg_ch_step_i,
    input  wire          ig_valid_i,
    input  wire [   4:0] ig_ch_i,
    input  wire [   1:0] ig_epoch_i,
    input  wire [  11:0] ig_i_i,
    input  wire [  11:0] ig_q_i,
    output wire          af_valid_o,
    output wire [   4:0] af_ch_o,
    output wire [   1:0] af_epoch_o,
    output wire [  11:0] af_i_o,
    output wire [  11:0] af_q_o
);

  // The channel enables and start flags come from flops of the register block, reset with the
  // lane, so no channel is enabled in the first clock after reset.
  reg [31:0] enable_q;
  reg [31:0] start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 32'd0;
      start_q  <= 32'd0;
    end else begin
      enable_q <= enable_d;
      start_q  <= start_d;
    end
  end

  rb_tim_aaf u_unit (
      .clk           (clk),
      .rst_n         (rst_n),
      .rg_ch_enable_i(enable_q),
      .rg_ch_start_i (start_q),
      .rg_ch_epoch_i (rg_ch_epoch_i),
      .rg_ch_step_i  (rg_ch_step_i),
      .ig_valid_i    (ig_valid_i),
      .ig_ch_i       (ig_ch_i),
      .ig_epoch_i    (ig_epoch_i),
      .ig_i_i        (ig_i_i),
      .ig_q_i        (ig_q_i),
      .af_valid_o    (af_valid_o),
      .af_ch_o       (af_ch_o),
      .af_epoch_o    (af_epoch_o),
      .af_i_o        (af_i_o),
      .af_q_o        (af_q_o)
  );

endmodule
