// Statistics counters
module rb_reg_stat #(
    parameter PORTS = 9
) (
    input  wire                clk,
    input  wire                rst_n,
    // increment events
    input  wire [   PORTS-1:0] st_valid_i,
    input  wire [ PORTS*6-1:0] st_ch_i,
    input  wire [ PORTS*4-1:0] st_id_i,
    input  wire [PORTS*16-1:0] st_inc_i,
    // register access, one request per transfer
    input  wire                acc_wait_i,
    output wire                acc_open_o,
    input  wire                acc_valid_i,
    input  wire                acc_clear_i,
    input  wire [         5:0] acc_ch_i,
    input  wire [         3:0] acc_id_i,
    output wire                acc_done_o,
    output wire [        31:0] acc_data_o,
    // set once the sweep after reset has cleared every counter
    output wire                ready_o
);

  `include "rb_defs.vh"

  localparam COUNTERS = RB_NUM_CH * RB_ST_COUNTERS;
  localparam ADDR_W = 10;
  localparam DATA_W = 32;
  localparam [ADDR_W-1:0] LAST_ADDR = COUNTERS - 1;
  localparam WAIT_W = 6;

  // Ports 0 to 3 (detector and header ports of lanes 0 and 1), 4 (decoder)
  // and 8 (records) keep sums, and the parity ports keep FIFOs. The port
  // order is set at the top level. The records port's ABORTED events go into
  // the decoder port's sums, which hold that counter already.
  localparam [15:0] DETECTOR_IDS = 16'd1 << RB_ST_DETECTED;
  localparam [15:0] HEADER_IDS = (16'd1 << RB_ST_NO_HEADER) | (16'd1 << RB_ST_RESERVED) |
      (16'd1 << RB_ST_OVERFLOW) | (16'd1 << RB_ST_LOCK_LOSS);
  localparam [15:0] DECODER_IDS = 16'd1 << RB_ST_ABORTED;
  localparam [15:0] RECORD_IDS = 16'd1 << RB_ST_DROPPED;
  localparam [PORTS*16-1:0] SUM_IDS = {
    RECORD_IDS,
    {((PORTS - 6) * 16) {1'b0}},
    DECODER_IDS,
    HEADER_IDS,
    DETECTOR_IDS,
    HEADER_IDS,
    DETECTOR_IDS
  };
  localparam [PORTS*4-1:0] SUM_W = {4'd8, {((PORTS - 6) * 4) {1'b0}}, 4'd4, 4'd1, 4'd1, 4'd1, 4'd1};
  localparam [PORTS*2-1:0] SUM_LANES = {
    2'b11, {((PORTS - 6) * 2) {1'b1}}, 2'b11, 2'b10, 2'b10, 2'b01, 2'b01
  };
  localparam DECODER_PORT = 4;
  localparam RECORD_PORT = PORTS - 1;

  // operations
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_INC = 2'd0;
  localparam [KIND_W-1:0] KIND_READ = 2'd1;
  localparam [KIND_W-1:0] KIND_CLEAR = 2'd2;

  // clear every counter after reset
  reg              sweep_q;
  reg [ADDR_W-1:0] sweep_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= {ADDR_W{1'b0}};
    end else if (sweep_q) begin
      sweep_q      <= sweep_addr_q != LAST_ADDR;
      sweep_addr_q <= sweep_addr_q + 1'b1;
    end
  end

  // queued increments
  wire                   inc_valid;
  wire [     ADDR_W-1:0] inc_addr;
  wire [RB_ST_INC_W-1:0] inc_amount;
  wire                   inc_take = inc_valid && !acc_valid_i && !sweep_q;
  wire                   drained;

  rb_reg_evq #(
      .PORTS    (PORTS),
      .SUM_IDS  (SUM_IDS),
      .SUM_W    (SUM_W),
      .SUM_LANES(SUM_LANES),
      .FOLD_SRC (RECORD_PORT),
      .FOLD_DST (DECODER_PORT),
      .FOLD_IDS (DECODER_IDS)
  ) u_evq (
      .clk         (clk),
      .rst_n       (rst_n),
      .st_valid_i  (st_valid_i),
      .st_ch_i     (st_ch_i),
      .st_id_i     (st_id_i),
      .st_inc_i    (st_inc_i),
      .inc_valid_o (inc_valid),
      .inc_addr_o  (inc_addr),
      .inc_amount_o(inc_amount),
      .inc_take_i  (inc_take),
      .idle_o      (drained)
  );

  // An access waits until the events that reached the ports before it are
  // counted, so that a read or clear sees them. It waits no longer than
  // 2^WAIT_W - 1 clocks, so that a steady event stream cannot starve it.
  reg  [WAIT_W-1:0] wait_q;
  wire              wait_over = &wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= {WAIT_W{1'b0}};
    end else if (!acc_wait_i) begin
      wait_q <= {WAIT_W{1'b0}};
    end else if (!wait_over) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign acc_open_o = drained || wait_over;

  // An access takes the slot ahead of the queue, which waits one clock.
  wire [     ADDR_W-1:0] acc_addr = {1'b0, acc_ch_i, 3'b000} + {3'b000, acc_ch_i, 1'b0} +
      {{(ADDR_W - RB_ST_ID_W) {1'b0}}, acc_id_i};
  wire issue = acc_valid_i || inc_take;
  wire [KIND_W-1:0] issue_kind = !acc_valid_i ? KIND_INC : acc_clear_i ? KIND_CLEAR : KIND_READ;
  wire [ADDR_W-1:0] issue_addr = acc_valid_i ? acc_addr : inc_addr;

  // read the counter
  reg read_valid_q;
  reg [KIND_W-1:0] read_kind_q;
  reg [ADDR_W-1:0] read_addr_q;
  reg [RB_ST_INC_W-1:0] read_amount_q;
  wire [DATA_W-1:0] ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_kind_q   <= issue_kind;
      read_addr_q   <= issue_addr;
      read_amount_q <= inc_amount;
    end
  end

  // A read misses the write made in its own clock and the write of the
  // operation just ahead of it. Forward the first here from the last write,
  // and the second in the next stage.
  reg                    write_valid_q;
  reg  [     ADDR_W-1:0] write_addr_q;
  reg  [     DATA_W-1:0] write_data_q;
  reg                    update_valid_q;
  reg  [     KIND_W-1:0] update_kind_q;
  reg  [     ADDR_W-1:0] update_addr_q;
  reg  [RB_ST_INC_W-1:0] update_amount_q;
  reg  [     DATA_W-1:0] update_base_q;
  reg                    update_hit_q;

  wire                   update_writes = update_valid_q && update_kind_q != KIND_READ;
  wire                   older_hit = write_valid_q && write_addr_q == read_addr_q;
  wire                   newer_hit = update_writes && update_addr_q == read_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= read_valid_q;
    end
  end

  always @(posedge clk) begin
    if (read_valid_q) begin
      update_kind_q   <= read_kind_q;
      update_addr_q   <= read_addr_q;
      update_amount_q <= read_amount_q;
      update_base_q   <= older_hit ? write_data_q : ram_rdata;
      update_hit_q    <= newer_hit;
    end
  end

  // add, clear or read
  wire [DATA_W-1:0] update_base = update_hit_q ? write_data_q : update_base_q;
  wire [DATA_W-1:0] update_sum = update_base + {{(DATA_W - RB_ST_INC_W) {1'b0}}, update_amount_q};
  wire [DATA_W-1:0] update_data = (update_kind_q == KIND_CLEAR) ? {DATA_W{1'b0}} : update_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= update_writes;
    end
  end

  always @(posedge clk) begin
    if (update_writes) begin
      write_addr_q <= update_addr_q;
      write_data_q <= update_data;
    end
  end

  rb_ram_1r1w #(
      .DEPTH(COUNTERS),
      .WIDTH(DATA_W)
  ) u_counters (
      .clk        (clk),
      .ram_re_i   (issue),
      .ram_raddr_i(issue_addr),
      .ram_rdata_o(ram_rdata),
      .ram_we_i   (update_writes || sweep_q),
      .ram_waddr_i(sweep_q ? sweep_addr_q : update_addr_q),
      .ram_wdata_i(sweep_q ? {DATA_W{1'b0}} : update_data)
  );

  // answer a read
  reg              done_q;
  reg [DATA_W-1:0] done_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q      <= 1'b0;
      done_data_q <= {DATA_W{1'b0}};
    end else begin
      done_q <= update_valid_q && update_kind_q == KIND_READ;
      if (update_valid_q && update_kind_q == KIND_READ) begin
        done_data_q <= update_base;
      end
    end
  end

  assign acc_done_o = done_q;
  assign acc_data_o = done_data_q;
  assign ready_o    = !sweep_q;

endmodule
