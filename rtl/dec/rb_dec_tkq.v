// Decoder ticket queue
module rb_dec_tkq #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 6,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             tq_push0_i,
    input  wire [WIDTH-1:0] tq_data0_i,
    input  wire             tq_push1_i,
    input  wire [WIDTH-1:0] tq_data1_i,
    input  wire             tq_pop_i,
    output wire [WIDTH-1:0] tq_head_o,
    output wire             tq_empty_o,
    output wire             tq_take0_o,
    output wire             tq_take1_o,
    output wire [ ADDR_W:0] tq_count_o
);

  reg  [ WIDTH-1:0] mem_q       [0:DEPTH-1];
  reg  [ADDR_W-1:0] wr_ptr_q;
  reg  [ADDR_W-1:0] rd_ptr_q;
  reg  [  ADDR_W:0] count_q;

  wire [  ADDR_W:0] push_count;
  wire [  ADDR_W:0] pop_count;
  wire [  ADDR_W:0] space;
  wire              take0;
  wire              take1;
  wire              pop;
  wire [ADDR_W-1:0] wr_ptr_next;

  // accept pushes while there is room
  assign space = DEPTH[ADDR_W:0] - count_q;
  assign take0 = tq_push0_i && (space != 0);
  assign take1 = tq_push1_i && (take0 ? (space > 1) : (space != 0));
  assign push_count = {{ADDR_W{1'b0}}, take0} + {{ADDR_W{1'b0}}, take1};
  assign pop = tq_pop_i && (count_q != 0);
  assign pop_count = {{ADDR_W{1'b0}}, pop};
  assign wr_ptr_next = wr_ptr_q + {{(ADDR_W - 1) {1'b0}}, take0};

  // store lane 0 first, then lane 1
  always @(posedge clk) begin
    if (take0) begin
      mem_q[wr_ptr_q] <= tq_data0_i;
    end
    if (take1) begin
      mem_q[wr_ptr_next] <= tq_data1_i;
    end
  end

  // advance pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      wr_ptr_q <= wr_ptr_q + push_count[ADDR_W-1:0];
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + push_count - pop_count;
    end
  end

  assign tq_head_o  = mem_q[rd_ptr_q];
  assign tq_empty_o = (count_q == 0);
  assign tq_count_o = count_q;
  assign tq_take0_o = take0;
  assign tq_take1_o = take1;

endmodule
