// Soft buffer write queue
module rb_sbuf_queue #(
    parameter DEPTH = 2,
    parameter WIDTH = 57
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push_i,
    input  wire [WIDTH-1:0] push_data_i,
    input  wire             pop_i,
    output wire             head_valid_o,
    output wire [WIDTH-1:0] head_data_o
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam LEVEL_W = $clog2(DEPTH + 1);

  reg [WIDTH-1:0] entry_q[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [LEVEL_W-1:0] level_q;

  wire do_pop = pop_i && (level_q != 0);
  wire do_push = push_i;

  // store entries
  always @(posedge clk) begin
    if (do_push) begin
      entry_q[wr_ptr_q] <= push_data_i;
    end
  end

  // advance pointers, which wrap because DEPTH is a power of two
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      level_q  <= {LEVEL_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      level_q <= level_q + {{(LEVEL_W - 1) {1'b0}}, do_push} - {{(LEVEL_W - 1) {1'b0}}, do_pop};
    end
  end

  assign head_valid_o = (level_q != 0);
  assign head_data_o  = entry_q[rd_ptr_q];

endmodule
