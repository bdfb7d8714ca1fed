// Synchronous FIFO
module rb_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push_i,
    input  wire [  WIDTH-1:0] push_data_i,
    input  wire               pop_i,
    output wire               valid_o,
    output wire               full_o,
    output wire [  WIDTH-1:0] data_o,
    output wire [COUNT_W-1:0] count_o
);

  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [31:0] FULL_COUNT = DEPTH;
  localparam [COUNT_W-1:0] FULL = FULL_COUNT[COUNT_W-1:0];

  reg [WIDTH-1:0] entry_q[0:DEPTH-1];
  reg [PTR_W-1:0] write_q;
  reg [PTR_W-1:0] read_q;
  reg [COUNT_W-1:0] count_q;

  // advance the pointers, wrapping at DEPTH
  wire [PTR_W-1:0] write_next = (write_q == LAST) ? {PTR_W{1'b0}} : write_q + 1'b1;
  wire [PTR_W-1:0] read_next = (read_q == LAST) ? {PTR_W{1'b0}} : read_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= {PTR_W{1'b0}};
      read_q  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push_i) begin
        write_q <= write_next;
      end
      if (pop_i) begin
        read_q <= read_next;
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_i) begin
      entry_q[write_q] <= push_data_i;
    end
  end

  assign valid_o = count_q != 0;
  assign full_o  = count_q == FULL;
  assign data_o  = entry_q[read_q];
  assign count_o = count_q;

endmodule
