// Header cover points
module rb_hdr_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       info_valid,
    input logic [1:0] info_rate,
    input logic [2:0] info_count,
    input logic       header_error,
    input logic       overflow
);

  c_rate_12 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_rate == 2'd0);
  c_rate_23 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_rate == 2'd1);
  c_rate_34 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_rate == 2'd2);

  c_count_1 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd0);
  c_count_2 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd1);
  c_count_3 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd2);
  c_count_4 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd3);
  c_count_5 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd4);
  c_count_6 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd5);
  c_count_7 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd6);
  c_count_8 :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && info_count == 3'd7);

  c_header_error :
  cover property (@(posedge clk) disable iff (!rst_n) header_error);
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow);

endmodule
