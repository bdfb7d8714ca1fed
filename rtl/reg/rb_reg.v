// Registers, statistics and interrupts
module rb_reg #(
    parameter ST_PORTS = 9
) (
    input wire clk,
    input wire rst_n,
    // paddr[1:0] is ignored by the specification
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [15:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire irq_o,
    output wire [63:0] rg_ch_enable_o,
    output wire [63:0] rg_ch_start_o,
    output wire [127:0] rg_ch_epoch_o,
    output wire [2047:0] rg_ch_step_o,
    output wire [1023:0] rg_ch_alarm_o,
    output wire [63:0] rg_alarm_o,
    output wire [63:0] rg_uw_o,
    output wire [15:0] rg_det_thr_o,
    output wire [15:0] rg_det_floor_o,
    output wire [7:0] rg_hdr_thr_o,
    output wire [31:0] rg_tim_loop_o,
    output wire [31:0] rg_car_loop_o,
    output wire [31:0] rg_agc_o,
    output wire [15:0] rg_lock_thr_o,
    output wire [19:0] rg_punct23_o,
    output wire [19:0] rg_punct34_o,
    output wire [31:0] rg_crc_poly_o,
    output wire [5:0] rg_crc_degree_o,
    output wire rg_crc_reflect_o,
    output wire [31:0] rg_crc_init_o,
    output wire [31:0] rg_crc_xorout_o,
    output wire [39:6] rg_ring_base_o,
    output wire [15:0] rg_ring_size_o,
    output wire rg_ring_enable_o,
    output wire rg_ring_start_o,
    output wire [15:0] rg_ring_cons_o,
    input wire [15:0] rc_ring_prod_i,
    input wire [15:0] rc_ring_fail_slot_i,
    input wire [15:0] rc_ring_fail_later_i,
    input wire [15:0] rc_ring_rsvd_i,
    input wire rc_ring_idle_i,
    input wire rc_ring_stopped_i,
    input wire rc_published_i,
    input wire rc_axi_err_i,
    input wire rc_drop_i,
    input wire [1:0] ln_lane_err_i,
    input wire [1:0] ln_hdr_err_i,
    input wire [1:0] ln_overflow_i,
    input wire pa_alarm_set_i,
    input wire [5:0] pa_alarm_ch_i,
    input wire [63:0] busy_i,
    input wire [ST_PORTS-1:0] st_valid_i,
    input wire [ST_PORTS*6-1:0] st_ch_i,
    input wire [ST_PORTS*4-1:0] st_id_i,
    input wire [ST_PORTS*16-1:0] st_inc_i
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  localparam DATA_W = 32;
  localparam ADDR_W = 16;
  localparam OFFSET_W = 4;
  localparam COUNTER_W = 4;
  localparam LANE_ERR_W = 16;
  localparam CRC_DEG_MIN = 8;
  localparam CRC_DEG_MAX = 32;
  localparam PUNCT_W = RB_PUNCT_MASK_W + RB_PUNCT_PERIOD_W;
  localparam RING_BASE_LSB = 6;
  localparam RING_BASE_HI_W = RB_AXI_ADDR_W - DATA_W;

  // writable fields
  localparam [DATA_W-1:0] SHIFT_FIELD = (1 << RB_LOOP_SHIFT_W) - 1;
  localparam [DATA_W-1:0] TIM_LOOP_MASK = (SHIFT_FIELD << RB_TIM_KP_LSB) |
      (SHIFT_FIELD << RB_TIM_KI_LSB) | (SHIFT_FIELD << RB_TIM_CLAMP_LSB);
  localparam [DATA_W-1:0] CAR_LOOP_MASK = (SHIFT_FIELD << RB_TIM_KP_LSB) |
      (SHIFT_FIELD << RB_TIM_KI_LSB) | (32'hFFFF << RB_CAR_CLAMP_LSB);
  localparam [DATA_W-1:0] AGC_MASK = (32'hFFFF << RB_AGC_TARGET_LSB) |
      (SHIFT_FIELD << RB_AGC_SHIFT_LSB) | (32'hFF << RB_AGC_HOLD_LSB);

  // address windows
  localparam [ADDR_W-1:0] CH_END = RB_REG_CH_BASE + RB_NUM_CH * RB_REG_CH_STRIDE;
  localparam [ADDR_W-1:0] ST_END = RB_REG_ST_BASE + RB_NUM_CH * RB_REG_ST_STRIDE;

  wire [ADDR_W-1:0] addr = {paddr[ADDR_W-1:2], 2'b00};
  wire in_ch = addr >= RB_REG_CH_BASE && addr < CH_END;
  wire in_st = addr >= RB_REG_ST_BASE && addr < ST_END;
  wire [RB_CH_W-1:0] ch_index = paddr[RB_CH_W+OFFSET_W-1:OFFSET_W];
  wire [OFFSET_W-1:0] ch_offset = {paddr[OFFSET_W-1:2], 2'b00};
  wire [RB_CH_W-1:0] st_ch = paddr[RB_CH_W+COUNTER_W+1:COUNTER_W+2];
  wire [COUNTER_W-1:0] st_id = paddr[COUNTER_W+1:2];
  wire st_counter = in_st && st_id < RB_ST_COUNTERS;

  // transfer phases
  wire stat_ready;
  reg acc_stat_q;
  reg acc_write_q;
  reg acc_ring_ctrl_q;
  reg stat_busy_q;
  reg stat_done_q;
  wire stat_done;
  wire [DATA_W-1:0] stat_data;

  wire setup = psel && !penable;
  wire access = psel && penable;
  wire complete = access && pready;
  wire write = complete && pwrite;

  // Counter accesses wait for the statistics pipeline. Every other access
  // completes at once, one clock after the sweep so that the read data
  // sampled for the first transfer shows STATUS.READY.
  reg apb_ready_q;

  wire stat_open;
  wire stat_wait = access && acc_stat_q && !stat_busy_q && apb_ready_q;
  wire stat_issue = stat_wait && stat_open;

  assign pready = apb_ready_q && (!acc_stat_q || (acc_write_q ? stat_open : stat_done || stat_done_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      acc_stat_q <= 1'b0;
      acc_write_q <= 1'b0;
      acc_ring_ctrl_q <= 1'b0;
      stat_busy_q <= 1'b0;
      stat_done_q <= 1'b0;
    end else begin
      apb_ready_q <= stat_ready;
      if (setup) begin
        acc_stat_q <= st_counter;
        acc_write_q <= pwrite;
        acc_ring_ctrl_q <= pwrite && addr == RB_REG_RING_CTRL;
      end
      if (complete) begin
        stat_busy_q <= 1'b0;
      end else if (stat_issue) begin
        stat_busy_q <= 1'b1;
      end
      if (complete) begin
        stat_done_q <= 1'b0;
      end else if (stat_done) begin
        stat_done_q <= 1'b1;
      end
    end
  end

  // global registers
  reg [DATA_W-1:0] uw_lo_q;
  reg [DATA_W-1:0] uw_hi_q;
  reg [15:0] det_thr_q;
  reg [15:0] det_floor_q;
  reg [7:0] hdr_thr_q;
  reg [DATA_W-1:0] tim_loop_q;
  reg [DATA_W-1:0] car_loop_q;
  reg [DATA_W-1:0] agc_q;
  reg [15:0] lock_thr_q;
  reg [PUNCT_W-1:0] punct23_q;
  reg [PUNCT_W-1:0] punct34_q;
  reg [DATA_W-1:0] crc_poly_q;
  reg [RB_CRC_DEG_W-1:0] crc_degree_q;
  reg crc_reflect_q;
  reg [DATA_W-1:0] crc_init_q;
  reg [DATA_W-1:0] crc_xorout_q;
  reg [DATA_W-1:RING_BASE_LSB] ring_base_lo_q;
  reg [RING_BASE_HI_W-1:0] ring_base_hi_q;
  reg [RB_RING_IDX_W-1:0] ring_size_q;
  reg ring_enable_q;
  reg [RB_RING_IDX_W-1:0] ring_cons_q;
  reg [LANE_ERR_W-1:0] lane_err0_q;
  reg [LANE_ERR_W-1:0] lane_err1_q;
  reg [DATA_W-1:0] axi_err_q;

  wire [RB_CRC_DEG_W-1:0] degree_wdata = pwdata[RB_CRC_DEG_W-1:0];
  wire degree_ok = degree_wdata >= CRC_DEG_MIN && degree_wdata <= CRC_DEG_MAX;

  // Restart the ring only from idle, and ignore the enable otherwise. The start leaves in the
  // clock that the write completes, so that the next access already reads the cleared ring. Its
  // address is decoded in the setup clock, and it skips the counter handshake, which no other
  // register waits for, to keep the path from the APB inputs to the start output short.
  wire ring_ctrl_write = access && apb_ready_q && acc_ring_ctrl_q;
  wire ring_start = ring_ctrl_write && pwdata[0] && !ring_enable_q && rc_ring_idle_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uw_lo_q        <= RB_UW_LO_RESET;
      uw_hi_q        <= RB_UW_HI_RESET;
      det_thr_q      <= RB_DET_THR_RESET[15:0];
      det_floor_q    <= RB_DET_FLOOR_RESET[15:0];
      hdr_thr_q      <= RB_HDR_THR_RESET[7:0];
      tim_loop_q     <= RB_TIM_LOOP_RESET;
      car_loop_q     <= RB_CAR_LOOP_RESET;
      agc_q          <= RB_AGC_RESET;
      lock_thr_q     <= RB_LOCK_THR_RESET[15:0];
      punct23_q      <= RB_PUNCT23_RESET[PUNCT_W-1:0];
      punct34_q      <= RB_PUNCT34_RESET[PUNCT_W-1:0];
      crc_poly_q     <= RB_CRC_POLY_RESET;
      crc_degree_q   <= RB_CRC_CFG_RESET[RB_CRC_DEG_W-1:0];
      crc_reflect_q  <= RB_CRC_CFG_RESET[RB_CRC_REFLECT_BIT];
      crc_init_q     <= {DATA_W{1'b0}};
      crc_xorout_q   <= {DATA_W{1'b0}};
      ring_base_lo_q <= {(DATA_W - RING_BASE_LSB) {1'b0}};
      ring_base_hi_q <= {RING_BASE_HI_W{1'b0}};
      ring_size_q    <= {RB_RING_IDX_W{1'b0}};
      ring_enable_q  <= 1'b0;
      ring_cons_q    <= {RB_RING_IDX_W{1'b0}};
    end else begin
      if (write && addr == RB_REG_UW_LO) uw_lo_q <= pwdata;
      if (write && addr == RB_REG_UW_HI) uw_hi_q <= pwdata;
      if (write && addr == RB_REG_DET_THR) det_thr_q <= pwdata[15:0];
      if (write && addr == RB_REG_DET_FLOOR) det_floor_q <= pwdata[15:0];
      if (write && addr == RB_REG_HDR_THR) hdr_thr_q <= pwdata[7:0];
      if (write && addr == RB_REG_TIM_LOOP) tim_loop_q <= pwdata & TIM_LOOP_MASK;
      if (write && addr == RB_REG_CAR_LOOP) car_loop_q <= pwdata & CAR_LOOP_MASK;
      if (write && addr == RB_REG_AGC) agc_q <= pwdata & AGC_MASK;
      if (write && addr == RB_REG_LOCK_THR) lock_thr_q <= pwdata[15:0];
      if (write && addr == RB_REG_PUNCT23) punct23_q <= pwdata[PUNCT_W-1:0];
      if (write && addr == RB_REG_PUNCT34) punct34_q <= pwdata[PUNCT_W-1:0];
      if (write && addr == RB_REG_CRC_POLY) crc_poly_q <= pwdata;
      if (write && addr == RB_REG_CRC_CFG) begin
        if (degree_ok) crc_degree_q <= degree_wdata;
        crc_reflect_q <= pwdata[RB_CRC_REFLECT_BIT];
      end
      if (write && addr == RB_REG_CRC_INIT) crc_init_q <= pwdata;
      if (write && addr == RB_REG_CRC_XOROUT) crc_xorout_q <= pwdata;
      if (write && addr == RB_REG_RING_BASE_LO) ring_base_lo_q <= pwdata[DATA_W-1:RING_BASE_LSB];
      if (write && addr == RB_REG_RING_BASE_HI) ring_base_hi_q <= pwdata[RING_BASE_HI_W-1:0];
      if (write && addr == RB_REG_RING_SIZE) ring_size_q <= pwdata[RB_RING_IDX_W-1:0];
      if (ring_ctrl_write && !pwdata[0]) ring_enable_q <= 1'b0;
      if (ring_start) ring_enable_q <= 1'b1;
      if (ring_start) ring_cons_q <= {RB_RING_IDX_W{1'b0}};
      if (write && addr == RB_REG_RING_CONS) ring_cons_q <= pwdata[RB_RING_IDX_W-1:0];
    end
  end

  // error counts, cleared by any write and saturating
  wire lane_err_clear = write && addr == RB_REG_LANE_ERR;
  wire axi_err_clear = write && addr == RB_REG_AXI_ERR;
  wire [LANE_ERR_W-1:0] lane_err0_base = lane_err_clear ? {LANE_ERR_W{1'b0}} : lane_err0_q;
  wire [LANE_ERR_W-1:0] lane_err1_base = lane_err_clear ? {LANE_ERR_W{1'b0}} : lane_err1_q;
  wire [DATA_W-1:0] axi_err_base = axi_err_clear ? {DATA_W{1'b0}} : axi_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_err0_q <= {LANE_ERR_W{1'b0}};
      lane_err1_q <= {LANE_ERR_W{1'b0}};
      axi_err_q   <= {DATA_W{1'b0}};
    end else begin
      lane_err0_q <= lane_err0_base +
          {{(LANE_ERR_W - 1) {1'b0}}, ln_lane_err_i[0] && !(&lane_err0_base)};
      lane_err1_q <= lane_err1_base +
          {{(LANE_ERR_W - 1) {1'b0}}, ln_lane_err_i[1] && !(&lane_err1_base)};
      axi_err_q <= axi_err_base + {{(DATA_W - 1) {1'b0}}, rc_axi_err_i && !(&axi_err_base)};
    end
  end

  // per-channel registers and alarms
  wire [DATA_W-1:0] ch_rdata;
  wire [RB_NUM_CH-1:0] drained;

  rb_reg_ch u_ch (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_i         (write && in_ch),
      .write_ch_i      (ch_index),
      .write_offset_i  (ch_offset),
      .wdata_i         (pwdata),
      .read_ch_i       (ch_index),
      .read_offset_i   (ch_offset),
      .rdata_o         (ch_rdata),
      .alarm_clear_lo_i(write && addr == RB_REG_ALARM_LO),
      .alarm_clear_hi_i(write && addr == RB_REG_ALARM_HI),
      .alarm_set_i     (pa_alarm_set_i),
      .alarm_ch_i      (pa_alarm_ch_i),
      .busy_i          (busy_i),
      .ch_enable_o     (rg_ch_enable_o),
      .ch_start_o      (rg_ch_start_o),
      .ch_epoch_o      (rg_ch_epoch_o),
      .ch_step_o       (rg_ch_step_o),
      .ch_alarm_o      (rg_ch_alarm_o),
      .alarm_o         (rg_alarm_o),
      .drained_o       (drained)
  );

  // interrupts
  wire [RB_IRQ_W-1:0] irq_status;
  wire [RB_IRQ_W-1:0] irq_enable;
  wire [  DATA_W-1:0] irq_coal;
  wire [RB_IRQ_W-1:1] irq_cause;

  assign irq_cause[RB_IRQ_LANE]     = |ln_lane_err_i;
  assign irq_cause[RB_IRQ_HEADER]   = |ln_hdr_err_i;
  assign irq_cause[RB_IRQ_OVERFLOW] = |ln_overflow_i;
  assign irq_cause[RB_IRQ_DROP]     = rc_drop_i;
  assign irq_cause[RB_IRQ_AXI]      = rc_axi_err_i;
  assign irq_cause[RB_IRQ_ALARM]    = pa_alarm_set_i;

  rb_reg_irq u_irq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cause_i       (irq_cause),
      .published_i   (rc_published_i),
      .status_write_i(write && addr == RB_REG_IRQ_STATUS),
      .enable_write_i(write && addr == RB_REG_IRQ_ENABLE),
      .coal_write_i  (write && addr == RB_REG_IRQ_COAL),
      .wdata_i       (pwdata),
      .status_o      (irq_status),
      .enable_o      (irq_enable),
      .coal_o        (irq_coal),
      .irq_o         (irq_o)
  );

  // statistics
  rb_reg_stat #(
      .PORTS(ST_PORTS)
  ) u_stat (
      .clk        (clk),
      .rst_n      (rst_n),
      .st_valid_i (st_valid_i),
      .st_ch_i    (st_ch_i),
      .st_id_i    (st_id_i),
      .st_inc_i   (st_inc_i),
      .acc_wait_i (stat_wait),
      .acc_open_o (stat_open),
      .acc_valid_i(stat_issue),
      .acc_clear_i(acc_write_q),
      .acc_ch_i   (st_ch),
      .acc_id_i   (st_id),
      .acc_done_o (stat_done),
      .acc_data_o (stat_data),
      .ready_o    (stat_ready)
  );

  // read data, sampled every clock of a transfer
  reg [DATA_W-1:0] read_value;
  reg              mapped;

  always @* begin
    mapped = 1'b1;
    case (addr)
      RB_REG_ID: read_value = RB_ID_VALUE;
      RB_REG_STATUS: read_value = {29'd0, rc_ring_stopped_i, rc_ring_idle_i, stat_ready};
      RB_REG_UW_LO: read_value = uw_lo_q;
      RB_REG_UW_HI: read_value = uw_hi_q;
      RB_REG_DET_THR: read_value = {16'd0, det_thr_q};
      RB_REG_HDR_THR: read_value = {24'd0, hdr_thr_q};
      RB_REG_TIM_LOOP: read_value = tim_loop_q;
      RB_REG_CAR_LOOP: read_value = car_loop_q;
      RB_REG_AGC: read_value = agc_q;
      RB_REG_LOCK_THR: read_value = {16'd0, lock_thr_q};
      RB_REG_PUNCT23: read_value = {{(DATA_W - PUNCT_W) {1'b0}}, punct23_q};
      RB_REG_PUNCT34: read_value = {{(DATA_W - PUNCT_W) {1'b0}}, punct34_q};
      RB_REG_DET_FLOOR: read_value = {16'd0, det_floor_q};
      RB_REG_CRC_POLY: read_value = crc_poly_q;
      RB_REG_CRC_CFG: begin
        read_value = {DATA_W{1'b0}};
        read_value[RB_CRC_DEG_W-1:0] = crc_degree_q;
        read_value[RB_CRC_REFLECT_BIT] = crc_reflect_q;
      end
      RB_REG_CRC_INIT: read_value = crc_init_q;
      RB_REG_CRC_XOROUT: read_value = crc_xorout_q;
      RB_REG_RING_BASE_LO: read_value = {ring_base_lo_q, {RING_BASE_LSB{1'b0}}};
      RB_REG_RING_BASE_HI: read_value = {{(DATA_W - RING_BASE_HI_W) {1'b0}}, ring_base_hi_q};
      RB_REG_RING_SIZE: read_value = {16'd0, ring_size_q};
      RB_REG_RING_CTRL: read_value = {31'd0, ring_enable_q};
      RB_REG_RING_PROD: read_value = {16'd0, rc_ring_prod_i};
      RB_REG_RING_CONS: read_value = {16'd0, ring_cons_q};
      RB_REG_RING_FAIL: read_value = {rc_ring_fail_later_i, rc_ring_fail_slot_i};
      RB_REG_RING_RSVD: read_value = {16'd0, rc_ring_rsvd_i};
      RB_REG_IRQ_STATUS: read_value = {{(DATA_W - RB_IRQ_W) {1'b0}}, irq_status};
      RB_REG_IRQ_ENABLE: read_value = {{(DATA_W - RB_IRQ_W) {1'b0}}, irq_enable};
      RB_REG_IRQ_COAL: read_value = irq_coal;
      RB_REG_LANE_ERR: read_value = {lane_err1_q, lane_err0_q};
      RB_REG_AXI_ERR: read_value = axi_err_q;
      RB_REG_DRAINED_LO: read_value = drained[RB_LANE_CH-1:0];
      RB_REG_DRAINED_HI: read_value = drained[RB_NUM_CH-1:RB_LANE_CH];
      RB_REG_ALARM_LO: read_value = rg_alarm_o[RB_LANE_CH-1:0];
      RB_REG_ALARM_HI: read_value = rg_alarm_o[RB_NUM_CH-1:RB_LANE_CH];
      default: begin
        read_value = in_ch ? ch_rdata : {DATA_W{1'b0}};
        mapped = in_ch || in_st;
      end
    endcase
  end

  reg [DATA_W-1:0] read_value_q;
  reg              error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_value_q <= {DATA_W{1'b0}};
      error_q      <= 1'b0;
    end else if (psel) begin
      read_value_q <= read_value;
      error_q      <= !mapped;
    end
  end

  assign prdata           = acc_stat_q ? stat_data : read_value_q;
  assign pslverr          = error_q;

  // configuration outputs
  assign rg_uw_o          = {uw_hi_q, uw_lo_q};
  assign rg_det_thr_o     = det_thr_q;
  assign rg_det_floor_o   = det_floor_q;
  assign rg_hdr_thr_o     = hdr_thr_q;
  assign rg_tim_loop_o    = tim_loop_q;
  assign rg_car_loop_o    = car_loop_q;
  assign rg_agc_o         = agc_q;
  assign rg_lock_thr_o    = lock_thr_q;
  assign rg_punct23_o     = punct23_q;
  assign rg_punct34_o     = punct34_q;
  assign rg_crc_poly_o    = crc_poly_q;
  assign rg_crc_degree_o  = crc_degree_q;
  assign rg_crc_reflect_o = crc_reflect_q;
  assign rg_crc_init_o    = crc_init_q;
  assign rg_crc_xorout_o  = crc_xorout_q;
  assign rg_ring_base_o   = {ring_base_hi_q, ring_base_lo_q};
  assign rg_ring_size_o   = ring_size_q;
  assign rg_ring_enable_o = ring_enable_q;
  assign rg_ring_start_o  = ring_start;
  assign rg_ring_cons_o   = ring_cons_q;

endmodule
