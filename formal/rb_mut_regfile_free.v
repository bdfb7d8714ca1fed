// Register file with free read data
module fakeregfile_64x64 (
    output wire [63:0] rdata_out,
    input  wire [ 5:0] raddr_in,
    input  wire        ren_in,
    input  wire [63:0] wdata_in,
    input  wire [ 5:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);

  (* anyseq *) reg [63:0] free_data;

  assign rdata_out = free_data;

endmodule
