// One-port RAM wrapper
module rb_ram_1p #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ram_en_i,
    input  wire              ram_we_i,
    input  wire [ADDR_W-1:0] ram_addr_i,
    input  wire [ WIDTH-1:0] ram_wdata_i,
    output wire [ WIDTH-1:0] ram_rdata_o
);

  localparam BITS = DEPTH * WIDTH;
  localparam FLOPS = (BITS <= 4096);
  localparam MACRO_DEPTH = (DEPTH >= 2048) ? 2048 : 256;
  localparam MACRO_WIDTH = (DEPTH >= 2048) ? 39 : 32;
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
        if (ram_en_i && ram_we_i) begin
          mem_q[ram_addr_i] <= ram_wdata_i;
        end
        if (ram_en_i && !ram_we_i) begin
          rdata_q <= mem_q[ram_addr_i];
        end
      end

      assign ram_rdata_o = rdata_q;
    end else begin : g_macro
      wire [BANKS*SLICES*MACRO_WIDTH-1:0] bank_rdata;
      wire [SLICES*MACRO_WIDTH-1:0] wdata_pad;
      wire [BANK_W-1:0] bank_sel;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      genvar b, s;

      assign wdata_pad  = {{(SLICES * MACRO_WIDTH - WIDTH) {1'b0}}, ram_wdata_i};
      assign macro_addr = ram_addr_i[MACRO_ADDR_W-1:0];
      if (BANKS > 1) begin : g_sel
        assign bank_sel = ram_addr_i[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_nosel
        assign bank_sel = 1'b0;
      end

      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        for (s = 0; s < SLICES; s = s + 1) begin : g_slice
          wire ce = ram_en_i && (bank_sel == b);
          wire [MACRO_WIDTH-1:0] rd;
          if (MACRO_DEPTH == 2048) begin : g_2048
            fakeram7_2048x39 u_macro (
                .rd_out (rd),
                .addr_in(macro_addr),
                .we_in  (ram_we_i),
                .wd_in  (wdata_pad[s*MACRO_WIDTH+:MACRO_WIDTH]),
                .clk    (clk),
                .ce_in  (ce)
            );
          end else begin : g_256
            fakeram7_256x32 u_macro (
                .rd_out (rd),
                .addr_in(macro_addr),
                .we_in  (ram_we_i),
                .wd_in  (wdata_pad[s*MACRO_WIDTH+:MACRO_WIDTH]),
                .clk    (clk),
                .ce_in  (ce)
            );
          end
          assign bank_rdata[(b*SLICES+s)*MACRO_WIDTH+:MACRO_WIDTH] = rd;
        end
      end

      // Macro words wider than the array leave their top bits unread.
      if (BANKS > 1) begin : g_mux
        reg [BANK_W-1:0] bank_sel_q;

        // remember the bank of the last read
        always @(posedge clk) begin
          if (ram_en_i && !ram_we_i) begin
            bank_sel_q <= bank_sel;
          end
        end

        /* verilator lint_off UNUSEDSIGNAL */
        wire [SLICES*MACRO_WIDTH-1:0] rdata_mux = bank_rdata[bank_sel_q*SLICES*MACRO_WIDTH+:SLICES*MACRO_WIDTH];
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
