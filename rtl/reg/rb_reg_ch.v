// Per-channel registers and alarms
module rb_reg_ch (
    input  wire          clk,
    input  wire          rst_n,
    // register write and read, by channel and register offset
    input  wire          write_i,
    input  wire [   5:0] write_ch_i,
    input  wire [   3:0] write_offset_i,
    input  wire [  31:0] wdata_i,
    input  wire [   5:0] read_ch_i,
    input  wire [   3:0] read_offset_i,
    output reg  [  31:0] rdata_o,
    // alarm bits, written one to clear in two halves
    input  wire          alarm_clear_lo_i,
    input  wire          alarm_clear_hi_i,
    input  wire          alarm_set_i,
    input  wire [   5:0] alarm_ch_i,
    input  wire [  63:0] busy_i,
    // configuration
    output wire [  63:0] ch_enable_o,
    output wire [  63:0] ch_start_o,
    output wire [ 127:0] ch_epoch_o,
    output wire [2047:0] ch_step_o,
    output wire [1023:0] ch_alarm_o,
    output wire [  63:0] alarm_o,
    output wire [  63:0] drained_o
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  localparam STEP_W = 32;
  localparam ALARM_CFG_W = 16;
  localparam THR_LSB = 0;
  localparam WIN_LSB = 16;
  localparam FIELD_W = 8;
  localparam DRAINED_BIT = 0;
  localparam ALARM_BIT = 1;

  localparam [ALARM_CFG_W-1:0] ALARM_CFG_RESET = {
    RB_CH_ALARM_RESET[WIN_LSB+:FIELD_W], RB_CH_ALARM_RESET[THR_LSB+:FIELD_W]
  };

  reg [RB_NUM_CH-1:0] enable_q;
  reg [RB_NUM_CH-1:0] start_q;
  reg [RB_NUM_CH-1:0] alarm_q;
  reg [RB_EPOCH_W-1:0] epoch_q[0:RB_NUM_CH-1];
  reg [STEP_W-1:0] step_q[0:RB_NUM_CH-1];
  reg [ALARM_CFG_W-1:0] alarm_cfg_q[0:RB_NUM_CH-1];

  // decode the write
  wire ctrl_write = write_i && write_offset_i == RB_REG_CH_CTRL;
  wire step_write = write_i && write_offset_i == RB_REG_CH_STEP;
  wire alarm_write = write_i && write_offset_i == RB_REG_CH_ALARM;
  wire [ALARM_CFG_W-1:0] alarm_wdata = {wdata_i[WIN_LSB+:FIELD_W], wdata_i[THR_LSB+:FIELD_W]};
  wire [RB_NUM_CH-1:0] alarm_clear = {
    alarm_clear_hi_i ? wdata_i : 32'd0, alarm_clear_lo_i ? wdata_i : 32'd0
  };

  wire [RB_NUM_CH-1:0] write_sel = {{(RB_NUM_CH - 1) {1'b0}}, 1'b1} << write_ch_i;

  // Enable starts the channel on a rise and moves its epoch on a fall.
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= {RB_NUM_CH{1'b0}};
      start_q  <= {RB_NUM_CH{1'b0}};
      alarm_q  <= {RB_NUM_CH{1'b0}};
      for (c = 0; c < RB_NUM_CH; c = c + 1) begin
        epoch_q[c]     <= {RB_EPOCH_W{1'b0}};
        step_q[c]      <= RB_CH_STEP_RESET;
        alarm_cfg_q[c] <= ALARM_CFG_RESET;
      end
    end else begin
      for (c = 0; c < RB_NUM_CH; c = c + 1) begin
        start_q[c] <= ctrl_write && write_sel[c] && wdata_i[0] && !enable_q[c];
        if (ctrl_write && write_sel[c]) begin
          enable_q[c] <= wdata_i[0];
          if (!wdata_i[0] && enable_q[c]) begin
            epoch_q[c] <= epoch_q[c] + 1'b1;
          end
        end
        if (step_write && write_sel[c]) begin
          step_q[c] <= wdata_i;
        end
        if (alarm_write && write_sel[c]) begin
          alarm_cfg_q[c] <= alarm_wdata;
        end

        // An alarm set with its clear stays set. Compare the channel only
        // under the set, because the parity unit does not reset the channel
        // field, and a shift by an unknown amount would make every bit unknown.
        alarm_q[c] <= (alarm_q[c] && !alarm_clear[c]) ||
            (alarm_set_i && alarm_ch_i == c[RB_CH_W-1:0]);
      end
    end
  end

  // outputs
  wire [RB_NUM_CH-1:0] drained = ~enable_q & ~busy_i;

  genvar g;
  generate
    for (g = 0; g < RB_NUM_CH; g = g + 1) begin : g_out
      assign ch_epoch_o[g*RB_EPOCH_W+:RB_EPOCH_W]   = epoch_q[g];
      assign ch_step_o[g*STEP_W+:STEP_W]            = step_q[g];
      assign ch_alarm_o[g*ALARM_CFG_W+:ALARM_CFG_W] = alarm_cfg_q[g];
    end
  endgenerate

  assign ch_enable_o = enable_q;
  assign ch_start_o  = start_q;
  assign alarm_o     = alarm_q;
  assign drained_o   = drained;

  // read the addressed register
  wire [ALARM_CFG_W-1:0] read_alarm_cfg = alarm_cfg_q[read_ch_i];

  always @* begin
    case (read_offset_i)
      RB_REG_CH_CTRL: rdata_o = {31'd0, enable_q[read_ch_i]};
      RB_REG_CH_STEP: rdata_o = step_q[read_ch_i];
      RB_REG_CH_ALARM: begin
        rdata_o = 32'd0;
        rdata_o[WIN_LSB+:FIELD_W] = read_alarm_cfg[FIELD_W+:FIELD_W];
        rdata_o[THR_LSB+:FIELD_W] = read_alarm_cfg[0+:FIELD_W];
      end
      RB_REG_CH_STATUS: begin
        rdata_o = 32'd0;
        rdata_o[DRAINED_BIT] = drained[read_ch_i];
        rdata_o[ALARM_BIT] = alarm_q[read_ch_i];
      end
      default: rdata_o = 32'd0;
    endcase
  end

endmodule
