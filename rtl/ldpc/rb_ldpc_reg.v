// LDPC pool registers
module rb_ldpc_reg #(
    parameter CORES       = 2,
    parameter QUEUE_DEPTH = 8,
    parameter COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    // APB
    input  wire [       13:0] paddr_i,
    input  wire               psel_i,
    input  wire               penable_i,
    input  wire               pwrite_i,
    input  wire [       31:0] pwdata_i,
    output wire [       31:0] prdata_o,
    output wire               pready_o,
    output wire               pslverr_o,
    output wire               irq_o,
    // control
    output wire               ctrl_enable_o,
    // profile and table accesses
    output wire               acc_req_o,
    output wire               acc_write_o,
    output wire [       13:2] acc_addr_o,
    output wire [       31:0] acc_wdata_o,
    input  wire               acc_done_i,
    input  wire [       31:0] acc_rdata_i,
    input  wire               acc_err_i,
    // pool state
    input  wire [        7:0] prof_busy_i,
    input  wire [  CORES-1:0] core_busy_i,
    input  wire [COUNT_W-1:0] oq_count_i,
    input  wire               in_idle_i,
    input  wire               out_idle_i,
    // events
    input  wire               hdr_accept_i,
    input  wire               ev_valid_i,
    input  wire [        2:0] ev_err_i,
    input  wire               ev_parity_i,
    input  wire [        5:0] ev_iter_i
);

  `include "rb_ldpc_defs.vh"
  `include "rb_ldpc_regs.vh"

  // statistics, in address order from STAT_PKT_IN
  localparam STATS = 6;
  localparam STAT_PKT_IN = 0;
  localparam STAT_PARITY_OK = 1;
  localparam STAT_PARITY_FAIL = 2;
  localparam STAT_FORMAT_ERR = 3;
  localparam STAT_TABLE_ERR = 4;
  localparam STAT_ITER_SUM = 5;

  reg pready_q;
  reg pslverr_q;
  reg [31:0] prdata_q;
  reg pending_q;
  reg acc_req_q;
  reg acc_write_q;
  reg [13:2] acc_addr_q;
  reg [31:0] acc_wdata_q;
  reg ctrl_enable_q;
  reg [LDPC_IRQ_W-1:0] irq_status_q;
  reg [LDPC_IRQ_W-1:0] irq_enable_q;

  // An access starts in the first clock of psel with no answer pending, so that a setup phase
  // lost to the reset release still completes, one clock later.
  wire start = psel_i && !pending_q && !pready_q;
  wire aligned = paddr_i[1:0] == 2'b00;
  wire to_table = paddr_i[13];
  wire to_prof = paddr_i[13:7] == LDPC_REG_PROF_BASE[13:7] && paddr_i[3:2] != 2'd3;
  wire forward = start && aligned && (to_table || to_prof);
  wire local_access = start && !forward;

  // pool registers
  wire [31:0] stat_word[0:STATS-1];
  reg [31:0] read_word;
  reg mapped;
  reg writable;
  wire idle = in_idle_i && out_idle_i && oq_count_i == 0 && core_busy_i == {CORES{1'b0}};
  wire [           31:0] status_word = {{(32 - COUNT_W) {1'b0}}, oq_count_i} << LDPC_STATUS_QUEUE_LSB |
      {{(32 - CORES) {1'b0}}, core_busy_i} << LDPC_STATUS_CORE_LSB | {31'd0, idle};

  always @(*) begin
    read_word = 32'd0;
    mapped    = aligned;
    writable  = 1'b0;
    case (paddr_i)
      LDPC_REG_ID: read_word = LDPC_ID_VALUE;
      LDPC_REG_CTRL: begin
        read_word = {31'd0, ctrl_enable_q};
        writable  = 1'b1;
      end
      LDPC_REG_STATUS: read_word = status_word;
      LDPC_REG_PROF_BUSY: read_word = {24'd0, prof_busy_i};
      LDPC_REG_IRQ_STATUS: begin
        read_word = {29'd0, irq_status_q};
        writable  = 1'b1;
      end
      LDPC_REG_IRQ_ENABLE: begin
        read_word = {29'd0, irq_enable_q};
        writable  = 1'b1;
      end
      LDPC_REG_STAT_PKT_IN: read_word = stat_word[STAT_PKT_IN];
      LDPC_REG_STAT_PARITY_OK: read_word = stat_word[STAT_PARITY_OK];
      LDPC_REG_STAT_PARITY_FAIL: read_word = stat_word[STAT_PARITY_FAIL];
      LDPC_REG_STAT_FORMAT_ERR: read_word = stat_word[STAT_FORMAT_ERR];
      LDPC_REG_STAT_TABLE_ERR: read_word = stat_word[STAT_TABLE_ERR];
      LDPC_REG_STAT_ITER_SUM: read_word = stat_word[STAT_ITER_SUM];
      LDPC_REG_STAT_CLEAR: writable = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  wire local_error = !mapped || (pwrite_i && !writable);
  wire local_write = local_access && pwrite_i && !local_error;

  // APB answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= 32'd0;
      pending_q   <= 1'b0;
      acc_req_q   <= 1'b0;
      acc_write_q <= 1'b0;
      acc_addr_q  <= 12'd0;
      acc_wdata_q <= 32'd0;
    end else begin
      acc_req_q <= forward;
      if (forward) begin
        pending_q   <= 1'b1;
        acc_write_q <= pwrite_i;
        acc_addr_q  <= paddr_i[13:2];
        acc_wdata_q <= pwdata_i;
      end

      if (local_access) begin
        pready_q  <= 1'b1;
        pslverr_q <= local_error;
        prdata_q  <= (pwrite_i || local_error) ? 32'd0 : read_word;
      end else if (acc_done_i) begin
        pending_q <= 1'b0;
        pready_q  <= 1'b1;
        pslverr_q <= acc_err_i;
        prdata_q  <= acc_write_q ? 32'd0 : acc_rdata_i;
      end else if (psel_i && penable_i && pready_q) begin
        pready_q <= 1'b0;
      end
    end
  end

  // control and interrupts
  wire write_ctrl = local_write && paddr_i == LDPC_REG_CTRL;
  wire write_irq_status = local_write && paddr_i == LDPC_REG_IRQ_STATUS;
  wire write_irq_enable = local_write && paddr_i == LDPC_REG_IRQ_ENABLE;
  wire write_stat_clear = local_write && paddr_i == LDPC_REG_STAT_CLEAR && pwdata_i[0];
  wire decoded = ev_valid_i && ev_err_i == LDPC_ERR_NONE;
  wire                  format_err = ev_valid_i && (ev_err_i == LDPC_ERR_SHORT || ev_err_i == LDPC_ERR_LONG ||
      ev_err_i == LDPC_ERR_DISABLED);
  wire table_err = ev_valid_i && ev_err_i == LDPC_ERR_TABLE;
  wire [LDPC_IRQ_W-1:0] irq_event;

  assign irq_event[LDPC_IRQ_PARITY_FAIL] = decoded && !ev_parity_i;
  assign irq_event[LDPC_IRQ_FORMAT_ERR]  = format_err;
  assign irq_event[LDPC_IRQ_TABLE_ERR]   = table_err;

  // The statistics clear takes effect in the access phase, one clock after the decode, so that
  // the address decode and the counters' adders sit in separate clocks.
  reg stat_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
      irq_status_q  <= {LDPC_IRQ_W{1'b0}};
      irq_enable_q  <= {LDPC_IRQ_W{1'b0}};
      stat_clear_q  <= 1'b0;
    end else begin
      stat_clear_q <= write_stat_clear;
      if (write_ctrl) begin
        ctrl_enable_q <= pwdata_i[LDPC_CTRL_ENABLE];
      end
      // a new event wins over the clear
      irq_status_q <= (irq_status_q & ~(write_irq_status ? pwdata_i[LDPC_IRQ_W-1:0] : {LDPC_IRQ_W{1'b0}})) |
          irq_event;
      if (write_irq_enable) begin
        irq_enable_q <= pwdata_i[LDPC_IRQ_W-1:0];
      end
    end
  end

  // statistics: the clear goes first, so an event in the clearing clock counts
  wire [31:0] stat_amount[0:STATS-1];

  assign stat_amount[STAT_PKT_IN]      = {31'd0, hdr_accept_i};
  assign stat_amount[STAT_PARITY_OK]   = {31'd0, decoded && ev_parity_i};
  assign stat_amount[STAT_PARITY_FAIL] = {31'd0, decoded && !ev_parity_i};
  assign stat_amount[STAT_FORMAT_ERR]  = {31'd0, format_err};
  assign stat_amount[STAT_TABLE_ERR]   = {31'd0, table_err};
  assign stat_amount[STAT_ITER_SUM]    = decoded ? {26'd0, ev_iter_i} : 32'd0;

  genvar s;
  generate
    for (s = 0; s < STATS; s = s + 1) begin : g_stat
      reg [31:0] count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= 32'd0;
        end else begin
          count_q <= (stat_clear_q ? 32'd0 : count_q) + stat_amount[s];
        end
      end

      assign stat_word[s] = count_q;
    end
  endgenerate

  assign prdata_o      = prdata_q;
  assign pready_o      = pready_q;
  assign pslverr_o     = pslverr_q;
  assign irq_o         = |(irq_status_q & irq_enable_q);
  assign ctrl_enable_o = ctrl_enable_q;
  assign acc_req_o     = acc_req_q;
  assign acc_write_o   = acc_write_q;
  assign acc_addr_o    = acc_addr_q;
  assign acc_wdata_o   = acc_wdata_q;

endmodule
