// Interrupt status and record coalescing
module rb_reg_irq (
    input  wire        clk,
    input  wire        rst_n,
    // causes other than RECORDS, one pulse each
    input  wire [ 6:1] cause_i,
    input  wire        published_i,
    // register writes
    input  wire        status_write_i,
    input  wire        enable_write_i,
    input  wire        coal_write_i,
    input  wire [31:0] wdata_i,
    // register values
    output wire [ 6:0] status_o,
    output wire [ 6:0] enable_o,
    output wire [31:0] coal_o,
    output wire        irq_o
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  localparam COUNT_W = 8;
  localparam TIMER_W = 24;
  localparam TIMER_LSB = 8;

  // coalescing timer states
  localparam TIMER_STATE_W = 2;
  localparam [TIMER_STATE_W-1:0] TIMER_IDLE = 2'd0;
  localparam [TIMER_STATE_W-1:0] TIMER_RUN = 2'd1;
  localparam [TIMER_STATE_W-1:0] TIMER_DONE = 2'd2;

  reg  [     RB_IRQ_W-1:0] status_q;
  reg  [     RB_IRQ_W-1:0] enable_q;
  reg  [             31:0] coal_q;
  reg  [      COUNT_W-1:0] published_q;
  reg  [TIMER_STATE_W-1:0] timer_state_q;
  reg  [      TIMER_W-1:0] timer_q;

  // A write of one to RECORDS restarts the count and the timer, and a record
  // published in that clock counts after the clear.
  wire                     records_clear = status_write_i && wdata_i[RB_IRQ_RECORDS];
  wire [      COUNT_W-1:0] count_limit = (coal_q[COUNT_W-1:0] == 0) ? 1 : coal_q[COUNT_W-1:0];
  wire [      TIMER_W-1:0] timer_limit = coal_q[TIMER_LSB+:TIMER_W];
  wire [      COUNT_W-1:0] published_base = records_clear ? {COUNT_W{1'b0}} : published_q;
  wire [TIMER_STATE_W-1:0] timer_base = records_clear ? TIMER_IDLE : timer_state_q;
  wire                     published_full = published_base == {COUNT_W{1'b1}};

  // raise RECORDS once the count reaches its limit or the timer runs out
  wire                     count_event = published_i && published_base + 1'b1 == count_limit;
  wire                     timer_expired = timer_q >= timer_limit && timer_limit != 0;
  wire                     timer_event = timer_state_q == TIMER_RUN && timer_expired;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      published_q   <= {COUNT_W{1'b0}};
      timer_state_q <= TIMER_IDLE;
      timer_q       <= {TIMER_W{1'b0}};
    end else begin
      published_q <= published_base + {{(COUNT_W - 1) {1'b0}}, published_i && !published_full};
      case (timer_base)
        TIMER_IDLE: begin
          if (published_i && timer_limit != 0) begin
            timer_state_q <= TIMER_RUN;
            timer_q       <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
          end else begin
            timer_state_q <= TIMER_IDLE;
          end
        end
        TIMER_RUN: begin
          if (timer_expired) begin
            timer_state_q <= TIMER_DONE;
          end else begin
            timer_state_q <= TIMER_RUN;
            timer_q       <= timer_q + 1'b1;
          end
        end
        default: begin
          timer_state_q <= TIMER_DONE;
        end
      endcase
    end
  end

  // a cause that arrives with its clear stays set
  wire [RB_IRQ_W-1:0] set = {cause_i[RB_IRQ_W-1:1], count_event || timer_event};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {RB_IRQ_W{1'b0}};
      enable_q <= {RB_IRQ_W{1'b0}};
      coal_q   <= RB_IRQ_COAL_RESET;
    end else begin
      status_q <= (status_q & ~(status_write_i ? wdata_i[RB_IRQ_W-1:0] : {RB_IRQ_W{1'b0}})) | set;
      if (enable_write_i) begin
        enable_q <= wdata_i[RB_IRQ_W-1:0];
      end
      if (coal_write_i) begin
        coal_q <= wdata_i;
      end
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign coal_o   = coal_q;
  assign irq_o    = |(status_q & enable_q);

endmodule
