// Code table and profile checker
module rb_ldpc_table_chk #(
    parameter int CORES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             acc_req,
    input logic             acc_done,
    input logic [      7:0] prof_enable,
    input logic [    239:0] prof_params,
    input logic [      7:0] prof_busy,
    input logic             hdr_accept,
    input logic [      2:0] hdr_prof,
    input logic             st_depart,
    input logic [      2:0] st_prof,
    input logic             table_write,
    input logic [      2:0] table_prof,
    input logic [CORES-1:0] tbl_req,
    input logic [CORES-1:0] tbl_gnt
);

  `include "rb_ldpc_defs.vh"

  int unsigned in_pool[LDPC_PROFILES];

  // every access is answered in the next clock
  a_answer :
  assert property (@(posedge clk) disable iff (!rst_n) acc_done == $past(acc_req))
  else $error("%m: table access not answered in the next clock");

  // a profile with a packet in the pool, or enabled, keeps its table
  a_table_locked :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |->
    in_pool[table_prof] == 0 && !prof_enable[table_prof])
  else $error("%m: table of profile %0d written while busy or enabled", table_prof);

  // a denied core request is granted in the next clock
  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_gnt != '1 |=> tbl_gnt == '1)
  else $error("%m: table copy port taken for two clocks in a row");

  genvar p;
  for (p = 0; p < LDPC_PROFILES; p = p + 1) begin : g_prof
    wire enter = hdr_accept && hdr_prof == p;
    wire leave = st_depart && st_prof == p;
    wire locked = in_pool[p] != 0 || prof_enable[p];

    wire [LDPC_PAR_W-1:0] params = prof_params[p*LDPC_PAR_W+:LDPC_PAR_W];
    logic [LDPC_PAR_W-1:0] params_q;
    logic locked_q;

    // count the profile's packets from header to status beat
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_pool[p] <= 0;
        locked_q   <= 1'b0;
        params_q   <= '0;
      end else begin
        in_pool[p] <= in_pool[p] + int'(enter) - int'(leave);
        locked_q   <= locked;
        params_q   <= params;
      end
    end

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) leave |-> in_pool[p] > 0 || enter)
    else $error("%m: status beat of profile %0d leaves with no packet of it in the pool", p);

    a_busy :
    assert property (@(posedge clk) disable iff (!rst_n) prof_busy[p] == (in_pool[p] != 0))
    else $error("%m: profile %0d busy %0d with %0d packets in the pool", p, prof_busy[p], in_pool[p]);

    a_params_locked :
    assert property (@(posedge clk) disable iff (!rst_n) locked_q |-> params == params_q)
    else $error("%m: parameters of profile %0d changed while busy or enabled", p);
  end

  c_port_taken :
  cover property (@(posedge clk) disable iff (!rst_n) |(tbl_req & ~tbl_gnt));

endmodule
