// Best of four modulo path metrics
module rb_dec_best4 #(
    parameter PM_W = 10,
    parameter ST_W = 6
) (
    input  wire [4*PM_W-1:0] bs_pm_i,
    input  wire [4*ST_W-1:0] bs_state_i,
    output wire [  PM_W-1:0] bs_pm_o,
    output wire [  ST_W-1:0] bs_state_o
);

  wire [PM_W-1:0] pm0 = bs_pm_i[0*PM_W+:PM_W];
  wire [PM_W-1:0] pm1 = bs_pm_i[1*PM_W+:PM_W];
  wire [PM_W-1:0] pm2 = bs_pm_i[2*PM_W+:PM_W];
  wire [PM_W-1:0] pm3 = bs_pm_i[3*PM_W+:PM_W];
  wire [PM_W-1:0] diff01 = pm0 - pm1;
  wire [PM_W-1:0] diff23 = pm2 - pm3;
  wire [PM_W-1:0] pm_a = diff01[PM_W-1] ? pm1 : pm0;
  wire [PM_W-1:0] pm_b = diff23[PM_W-1] ? pm3 : pm2;
  wire [ST_W-1:0] st_a = diff01[PM_W-1] ? bs_state_i[1*ST_W+:ST_W] : bs_state_i[0*ST_W+:ST_W];
  wire [ST_W-1:0] st_b = diff23[PM_W-1] ? bs_state_i[3*ST_W+:ST_W] : bs_state_i[2*ST_W+:ST_W];
  wire [PM_W-1:0] diff_ab = pm_a - pm_b;

  // the lower state wins a tie
  assign bs_pm_o = diff_ab[PM_W-1] ? pm_b : pm_a;
  assign bs_state_o = diff_ab[PM_W-1] ? st_b : st_a;

endmodule
