// Timing recovery
module rb_tim (
    input  wire clk,
    input  wire rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [1023:0] rg_ch_step_i,
    input  wire [31:0] rg_tim_loop_i,
    input  wire ig_valid_i,
    input  wire [4:0] ig_ch_i,
    input  wire [1:0] ig_epoch_i,
    input  wire [11:0] ig_i_i,
    input  wire [11:0] ig_q_i,
    input  wire dt_tseed_valid_i,
    input  wire [4:0] dt_tseed_ch_i,
    input  wire dt_tseed_half_i,
    input  wire [7:0] dt_tseed_frac_i,
    output wire tm_valid_o,
    output wire [4:0] tm_ch_o,
    output wire [1:0] tm_epoch_o,
    output wire tm_phase_o,
    output wire [15:0] tm_sym_o,
    output wire tm_tseq_o,
    output wire [11:0] tm_i_o,
    output wire [11:0] tm_q_o
);

  // placeholder until the unit is written
  assign tm_valid_o = 0;
  assign tm_ch_o = 0;
  assign tm_epoch_o = 0;
  assign tm_phase_o = 0;
  assign tm_sym_o = 0;
  assign tm_tseq_o = 0;
  assign tm_i_o = 0;
  assign tm_q_o = 0;

endmodule
