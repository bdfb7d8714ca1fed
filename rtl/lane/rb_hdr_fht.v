// Header Hadamard decoder
module rb_hdr_fht (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         fh_valid_i,
    input  wire [383:0] fh_values_i,
    input  wire [ 27:0] fh_energy_i,
    input  wire [  7:0] fh_thr_i,
    output wire         fh_valid_o,
    output wire [  4:0] fh_index_o,
    output wire         fh_negative_o,
    output wire         fh_pass_o
);

  localparam POINTS = 32;
  localparam IN_W = 12;
  localparam COEF_W = IN_W + 5;
  localparam MAG_W = COEF_W;
  localparam INDEX_W = 5;
  localparam ENERGY_W = 28;
  localparam THR_W = 8;
  localparam CAND_W = MAG_W + INDEX_W + 1;
  localparam SQUARE_W = 2 * MAG_W;
  localparam BOUND_W = ENERGY_W + THR_W;
  localparam DEPTH = 11;

  // carry valid and energy beside the datapath
  reg [DEPTH-1:0] valid_pipe;
  reg [ENERGY_W-1:0] energy_pipe[1:9];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {DEPTH{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[DEPTH-2:0], fh_valid_i};
    end
  end

  always @(posedge clk) begin
    energy_pipe[1] <= fh_energy_i;
    for (k = 2; k <= 9; k = k + 1) begin
      energy_pipe[k] <= energy_pipe[k-1];
    end
  end

  // five butterfly stages, one a clock
  wire [POINTS*(IN_W+1)-1:0] stage1;
  wire [POINTS*(IN_W+2)-1:0] stage2;
  wire [POINTS*(IN_W+3)-1:0] stage3;
  wire [POINTS*(IN_W+4)-1:0] stage4;
  wire [POINTS*(IN_W+5)-1:0] stage5;

  rb_hdr_bfly #(
      .POINTS(POINTS),
      .IN_W  (IN_W),
      .SPAN  (1)
  ) u_bfly1 (
      .clk        (clk),
      .bf_values_i(fh_values_i),
      .bf_values_o(stage1)
  );

  rb_hdr_bfly #(
      .POINTS(POINTS),
      .IN_W  (IN_W + 1),
      .SPAN  (2)
  ) u_bfly2 (
      .clk        (clk),
      .bf_values_i(stage1),
      .bf_values_o(stage2)
  );

  rb_hdr_bfly #(
      .POINTS(POINTS),
      .IN_W  (IN_W + 2),
      .SPAN  (4)
  ) u_bfly3 (
      .clk        (clk),
      .bf_values_i(stage2),
      .bf_values_o(stage3)
  );

  rb_hdr_bfly #(
      .POINTS(POINTS),
      .IN_W  (IN_W + 3),
      .SPAN  (8)
  ) u_bfly4 (
      .clk        (clk),
      .bf_values_i(stage3),
      .bf_values_o(stage4)
  );

  rb_hdr_bfly #(
      .POINTS(POINTS),
      .IN_W  (IN_W + 4),
      .SPAN  (16)
  ) u_bfly5 (
      .clk        (clk),
      .bf_values_i(stage4),
      .bf_values_o(stage5)
  );

  // magnitude, index and sign of every coefficient
  reg [POINTS*CAND_W-1:0] cand5;
  reg [POINTS*CAND_W-1:0] cand6;
  reg [COEF_W-1:0] coef;
  integer v;

  always @* begin
    for (v = 0; v < POINTS; v = v + 1) begin
      coef = stage5[v*COEF_W+:COEF_W];
      cand5[v*CAND_W+:CAND_W] = {
        coef[COEF_W-1] ? (~coef + 1'b1) : coef, v[INDEX_W-1:0], coef[COEF_W-1]
      };
    end
  end

  always @(posedge clk) begin
    cand6 <= cand5;
  end

  // Pick the larger magnitude, and the lower index on a tie, as the reference
  // model's argmax does.
  function automatic [CAND_W-1:0] pick;
    input [CAND_W-1:0] low;
    input [CAND_W-1:0] high;
    begin
      pick = (high[CAND_W-1:INDEX_W+1] > low[CAND_W-1:INDEX_W+1]) ? high : low;
    end
  endfunction

  // search two levels a clock
  reg [8*CAND_W-1:0] cand7;
  reg [2*CAND_W-1:0] cand8;
  reg [CAND_W-1:0] cand9;
  integer n;

  always @(posedge clk) begin
    for (n = 0; n < 8; n = n + 1) begin
      cand7[n*CAND_W+:CAND_W] <= pick(
          pick(
              cand6[(4*n)*CAND_W+:CAND_W], cand6[(4*n+1)*CAND_W+:CAND_W]
          ),
          pick(
              cand6[(4*n+2)*CAND_W+:CAND_W], cand6[(4*n+3)*CAND_W+:CAND_W])
      );
    end
    for (n = 0; n < 2; n = n + 1) begin
      cand8[n*CAND_W+:CAND_W] <= pick(
          pick(
              cand7[(4*n)*CAND_W+:CAND_W], cand7[(4*n+1)*CAND_W+:CAND_W]
          ),
          pick(
              cand7[(4*n+2)*CAND_W+:CAND_W], cand7[(4*n+3)*CAND_W+:CAND_W])
      );
    end
    cand9 <= pick(cand8[0+:CAND_W], cand8[CAND_W+:CAND_W]);
  end

  // quality check: 8 C^2 >= q E, and a header of zeros never passes
  reg [SQUARE_W-1:0] square10;
  reg [ BOUND_W-1:0] bound10;
  reg                empty10;
  reg [   INDEX_W:0] decision10;
  reg [   INDEX_W:0] decision11;
  reg                pass11;

  always @(posedge clk) begin
    square10   <= cand9[CAND_W-1:INDEX_W+1] * cand9[CAND_W-1:INDEX_W+1];
    bound10    <= fh_thr_i * energy_pipe[9];
    empty10    <= energy_pipe[9] == {ENERGY_W{1'b0}};
    decision10 <= cand9[INDEX_W:0];
    decision11 <= decision10;
    pass11     <= !empty10 && ({square10, 3'b000} >= {{(SQUARE_W + 3 - BOUND_W) {1'b0}}, bound10});
  end

  assign fh_valid_o    = valid_pipe[DEPTH-1];
  assign fh_index_o    = decision11[INDEX_W:1];
  assign fh_negative_o = decision11[0];
  assign fh_pass_o     = pass11;

endmodule
