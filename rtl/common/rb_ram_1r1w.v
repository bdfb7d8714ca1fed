// One-read one-write RAM wrapper
module rb_ram_1r1w #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 64,
    parameter ADDR_W = $clog2(DEPTH),
    parameter MACRO  = 0
) (
    input  wire              clk,
    input  wire              ram_re_i,
    input  wire [ADDR_W-1:0] ram_raddr_i,
    output wire [ WIDTH-1:0] ram_rdata_o,
    input  wire              ram_we_i,
    input  wire [ADDR_W-1:0] ram_waddr_i,
    input  wire [ WIDTH-1:0] ram_wdata_i
);

  localparam BITS = DEPTH * WIDTH;
  // Arrays up to 4,096 bits stay in flops unless MACRO asks for the macros.
  localparam FLOPS = (BITS <= 4096) && (MACRO == 0);
  // Deep arrays are banked over 64-word macros, because the pins of the 128-word register file
  // leave router violations at its edges in every block laid out with it.
  localparam MACRO_DEPTH = (DEPTH >= 64) ? 64 : 32;
  localparam MACRO_WIDTH = (DEPTH >= 64) ? 64 : 46;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  generate
    if (FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // store and read
      always @(posedge clk) begin
        if (ram_we_i) begin
          mem_q[ram_waddr_i] <= ram_wdata_i;
        end
        if (ram_re_i) begin
          rdata_q <= mem_q[ram_raddr_i];
        end
      end

      assign ram_rdata_o = rdata_q;
    end else begin : g_macro
      wire [BANKS*SLICES*MACRO_WIDTH-1:0] bank_rdata;
      wire [SLICES*MACRO_WIDTH-1:0] wdata_pad;
      wire [BANK_W-1:0] rbank;
      wire [BANK_W-1:0] wbank;
      genvar b, s;

      assign wdata_pad = {{(SLICES * MACRO_WIDTH - WIDTH) {1'b0}}, ram_wdata_i};
      if (BANKS > 1) begin : g_sel
        assign rbank = ram_raddr_i[ADDR_W-1:MACRO_ADDR_W];
        assign wbank = ram_waddr_i[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_nosel
        assign rbank = 1'b0;
        assign wbank = 1'b0;
      end

      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        for (s = 0; s < SLICES; s = s + 1) begin : g_slice
          wire re = ram_re_i && (rbank == b);
          wire we = ram_we_i && (wbank == b);
          wire [MACRO_WIDTH-1:0] rd;
          if (MACRO_DEPTH == 64) begin : g_64
            fakeregfile_64x64 u_macro (
                .rdata_out(rd),
                .raddr_in (ram_raddr_i[MACRO_ADDR_W-1:0]),
                .ren_in   (re),
                .wdata_in (wdata_pad[s*MACRO_WIDTH+:MACRO_WIDTH]),
                .waddr_in (ram_waddr_i[MACRO_ADDR_W-1:0]),
                .wen_in   (we),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else begin : g_32
            fakeregfile_32x46 u_macro (
                .rdata_out(rd),
                .raddr_in (ram_raddr_i[MACRO_ADDR_W-1:0]),
                .ren_in   (re),
                .wdata_in (wdata_pad[s*MACRO_WIDTH+:MACRO_WIDTH]),
                .waddr_in (ram_waddr_i[MACRO_ADDR_W-1:0]),
                .wen_in   (we),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
          assign bank_rdata[(b*SLICES+s)*MACRO_WIDTH+:MACRO_WIDTH] = rd;
        end
      end

      // Macro words wider than the array leave their top bits unread.
      if (BANKS > 1) begin : g_mux
        reg [BANK_W-1:0] rbank_q;

        // remember the bank of the last read
        always @(posedge clk) begin
          if (ram_re_i) begin
            rbank_q <= rbank;
          end
        end

        /* verilator lint_off UNUSEDSIGNAL */
        wire [SLICES*MACRO_WIDTH-1:0] rdata_mux = bank_rdata[rbank_q*SLICES*MACRO_WIDTH+:SLICES*MACRO_WIDTH];
        /* verilator lint_on UNUSEDSIGNAL */
        assign ram_rdata_o = rdata_mux[WIDTH-1:0];
      end else begin : g_nomux
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SLICES*MACRO_WIDTH-1:0] rdata_mux = bank_rdata;
        /* verilator lint_on UNUSEDSIGNAL */
        assign ram_rdata_o = rdata_mux[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
