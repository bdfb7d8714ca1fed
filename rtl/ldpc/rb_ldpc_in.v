// LDPC pool input and dispatch
module rb_ldpc_in #(
    parameter CORES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    // input stream
    input  wire             s_axis_tvalid_i,
    output wire             s_axis_tready_o,
    input  wire [    127:0] s_axis_tdata_i,
    input  wire             s_axis_tlast_i,
    // control and profiles
    input  wire             ctrl_enable_i,
    input  wire [      7:0] prof_enable_i,
    input  wire [ 8*30-1:0] prof_params_i,
    input  wire [  8*8-1:0] prof_last_beat_i,
    input  wire [ 8*11-1:0] prof_k_i,
    // header acceptance
    output wire             hdr_accept_o,
    output wire [      2:0] hdr_prof_o,
    // order queue
    input  wire             oq_full_i,
    output wire             oq_push_o,
    output wire [     50:0] oq_data_o,
    // loading buffers
    input  wire [CORES-1:0] ld_free_i,
    output wire [CORES-1:0] ld_we_o,
    output wire [      4:0] ld_col_o,
    output wire [    511:0] ld_data_o,
    output wire [CORES-1:0] ld_start_o,
    output wire [     29:0] ld_params_o,
    output wire             idle_o
);

  `include "rb_ldpc_defs.vh"

  // packet states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_HEAD = 2'd0;
  localparam [STATE_W-1:0] ST_LOAD = 2'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 2'd2;

  // The accumulator holds what is left of the column being filled (below Z bytes) plus one
  // beat, because a column is written in the clock after its last byte arrives.
  localparam ACC_BYTES = LDPC_ZMAX + LDPC_BEAT_LLRS;
  localparam ACC_W = ACC_BYTES * LDPC_LLR_W;
  localparam FILL_W = 7;

  reg [STATE_W-1:0] state_q;
  reg [31:0] tag_q;
  reg [LDPC_PROF_W-1:0] prof_q;
  reg [LDPC_PAR_W-1:0] params_q;
  reg [LDPC_CORE_W-1:0] core_q;
  reg [LDPC_ERR_W-1:0] drain_err_q;
  reg [LDPC_IN_BEAT_W-1:0] beat_q;
  reg [LDPC_IN_BEAT_W-1:0] last_beat_q;
  reg [LDPC_K_W-1:0] k_q;

  reg fill_active_q;
  reg fill_good_q;
  reg [LDPC_CORE_W-1:0] fill_core_q;
  reg [LDPC_COL_W-1:0] fill_col_q;
  reg [LDPC_PAR_W-1:0] fill_params_q;
  reg [FILL_W-1:0] fill_q;
  reg [ACC_W-1:0] acc_q;
  reg [CORES-1:0] start_q;
  reg [LDPC_PAR_W-1:0] start_params_q;

  // header fields and the profile named by it
  wire [LDPC_PROF_W-1:0] hdr_prof = s_axis_tdata_i[LDPC_HDR_PROF_LSB+:LDPC_PROF_W];
  wire hdr_enabled = prof_enable_i[hdr_prof];
  wire [LDPC_PAR_W-1:0] hdr_params = prof_params_i[hdr_prof*LDPC_PAR_W+:LDPC_PAR_W];

  // packet length and information bits of the header's profile
  wire [LDPC_IN_BEAT_W-1:0] hdr_last_beat = prof_last_beat_i[hdr_prof*LDPC_IN_BEAT_W+:LDPC_IN_BEAT_W];
  wire [LDPC_K_W-1:0] hdr_k = prof_k_i[hdr_prof*LDPC_K_W+:LDPC_K_W];

  // cores held by a packet that has not started yet
  wire [CORES-1:0] held;
  wire [CORES-1:0] free = ld_free_i & ~held;
  reg [LDPC_CORE_W-1:0] pick_core;
  integer i;

  // choose the lowest-numbered free core
  always @(*) begin
    pick_core = {LDPC_CORE_W{1'b0}};
    for (i = CORES - 1; i >= 0; i = i - 1) begin
      if (free[i]) begin
        pick_core = i[LDPC_CORE_W-1:0];
      end
    end
  end

  // column filling
  wire [LDPC_Z_W-1:0] fill_z = fill_params_q[LDPC_PAR_Z_LSB+:LDPC_Z_W];
  wire [LDPC_NB_W-1:0] fill_nb = fill_params_q[LDPC_PAR_NB_LSB+:LDPC_NB_W];
  wire emit = fill_active_q && ({1'b0, fill_q} >= {1'b0, fill_z});
  wire fill_last = {1'b0, fill_col_q} == fill_nb - 1'b1;
  wire emit_last = emit && fill_last;
  // Hold the beat while a second column is already complete, which only happens for Z below 16.
  wire [CORES-1:0] start;
  wire stall = fill_active_q && !fill_last && ({1'b0, fill_q} >= {fill_z, 1'b0});

  // stream handshake
  wire head_ready = ctrl_enable_i && |free && !oq_full_i;
  wire ready = (state_q == ST_HEAD) ? head_ready : (state_q == ST_LOAD) ? !stall : 1'b1;
  wire beat = s_axis_tvalid_i && ready;
  wire head_beat = beat && state_q == ST_HEAD;
  wire load_beat = beat && state_q == ST_LOAD;
  wire drain_beat = beat && state_q == ST_DRAIN;

  // length checks of an LLR beat
  wire is_last = beat_q == last_beat_q;
  wire short_end = load_beat && s_axis_tlast_i && !is_last;
  wire long_end = load_beat && !s_axis_tlast_i && is_last;
  wire good_end = load_beat && s_axis_tlast_i && is_last;
  wire first = beat_q == {LDPC_IN_BEAT_W{1'b0}};
  wire append = load_beat && !short_end && !long_end;
  wire restart = append && first;
  wire drop = (short_end || long_end) && !first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_HEAD;
      tag_q       <= 32'd0;
      prof_q      <= {LDPC_PROF_W{1'b0}};
      params_q    <= {LDPC_PAR_W{1'b0}};
      core_q      <= {LDPC_CORE_W{1'b0}};
      drain_err_q <= LDPC_ERR_NONE;
      beat_q      <= {LDPC_IN_BEAT_W{1'b0}};
      last_beat_q <= {LDPC_IN_BEAT_W{1'b0}};
      k_q         <= {LDPC_K_W{1'b0}};
    end else begin
      // header
      if (head_beat && !s_axis_tlast_i) begin
        tag_q       <= s_axis_tdata_i[LDPC_HDR_TAG_LSB+:32];
        prof_q      <= hdr_prof;
        params_q    <= hdr_params;
        core_q      <= pick_core;
        drain_err_q <= LDPC_ERR_DISABLED;
        beat_q      <= {LDPC_IN_BEAT_W{1'b0}};
        last_beat_q <= hdr_last_beat;
        k_q         <= hdr_k;
        state_q     <= hdr_enabled ? ST_LOAD : ST_DRAIN;
      end

      // LLR beats
      if (load_beat) begin
        beat_q <= beat_q + 1'b1;
        if (short_end || good_end) begin
          state_q <= ST_HEAD;
        end else if (long_end) begin
          drain_err_q <= LDPC_ERR_LONG;
          state_q     <= ST_DRAIN;
        end
      end

      // discarded beats up to tlast
      if (drain_beat && s_axis_tlast_i) begin
        state_q <= ST_HEAD;
      end
    end
  end

  // accumulator: drop the written column, then place the beat behind what is left
  wire fill_empty = !fill_active_q || emit_last || restart;
  wire [FILL_W-1:0] fill_base = fill_empty ? {FILL_W{1'b0}} : emit ? fill_q - fill_z : fill_q;
  // only the low beat of the shifted accumulator can still hold bytes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] acc_shifted = acc_q >> {fill_z, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          ACC_W-1:0] acc_kept = emit ? {acc_q[ACC_W-1:LDPC_BEAT_W], acc_shifted[LDPC_BEAT_W-1:0]} : acc_q;
  wire [          ACC_W-1:0] beat_window = {{(ACC_W - LDPC_BEAT_W) {1'b0}}, {LDPC_BEAT_W{1'b1}}} << {fill_base, 3'b000};
  wire [          ACC_W-1:0] beat_placed = {{(ACC_W - LDPC_BEAT_W) {1'b0}}, s_axis_tdata_i} << {fill_base, 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q  <= 1'b0;
      fill_good_q    <= 1'b0;
      fill_core_q    <= {LDPC_CORE_W{1'b0}};
      fill_col_q     <= {LDPC_COL_W{1'b0}};
      fill_params_q  <= {LDPC_PAR_W{1'b0}};
      fill_q         <= {FILL_W{1'b0}};
      start_q        <= {CORES{1'b0}};
      start_params_q <= {LDPC_PAR_W{1'b0}};
    end else begin
      // take over the packet at its first LLR beat
      if (restart) begin
        fill_active_q <= 1'b1;
        fill_good_q   <= 1'b0;
        fill_core_q   <= core_q;
        fill_col_q    <= {LDPC_COL_W{1'b0}};
        fill_params_q <= params_q;
      end else if (drop || emit_last) begin
        fill_active_q <= 1'b0;
      end else if (emit) begin
        fill_col_q <= fill_col_q + 1'b1;
      end
      if (good_end) begin
        fill_good_q <= 1'b1;
      end
      fill_q  <= fill_base + (append ? LDPC_BEAT_LLRS[FILL_W-1:0] : {FILL_W{1'b0}});

      // start the core in the clock after its last column
      start_q <= start;
      if (emit_last && fill_good_q) begin
        start_params_q <= fill_params_q;
      end
    end
  end

  always @(posedge clk) begin
    if (append || emit) begin
      acc_q <= (acc_kept & ~beat_window) | (append ? beat_placed : {ACC_W{1'b0}});
    end
  end

  // order queue entry at the packet's last beat
  reg [ LDPC_ERR_W-1:0] end_err;
  reg [LDPC_CORE_W-1:0] end_core;
  reg [   LDPC_K_W-1:0] end_k;
  reg [           31:0] end_tag;
  reg [LDPC_PROF_W-1:0] end_prof;

  always @(*) begin
    end_tag  = tag_q;
    end_prof = prof_q;
    end_core = {LDPC_CORE_W{1'b0}};
    end_k    = {LDPC_K_W{1'b0}};
    case (state_q)
      ST_HEAD: begin
        end_tag  = s_axis_tdata_i[LDPC_HDR_TAG_LSB+:32];
        end_prof = hdr_prof;
        end_err  = hdr_enabled ? LDPC_ERR_SHORT : LDPC_ERR_DISABLED;
      end
      ST_LOAD: begin
        end_err = is_last ? LDPC_ERR_NONE : LDPC_ERR_SHORT;
        if (is_last) begin
          end_core = core_q;
          end_k    = k_q;
        end
      end
      default: begin
        end_err = drain_err_q;
      end
    endcase
  end

  assign oq_push_o = beat && s_axis_tlast_i;
  assign oq_data_o = {end_k, end_err, end_core, end_prof, end_tag};

  // column write
  wire [LDPC_COLUMN_W-1:0] column_mask = ~({LDPC_COLUMN_W{1'b1}} << {fill_z, 3'b000});

  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : g_core
      localparam [LDPC_CORE_W-1:0] CORE_ID = c;

      assign held[c]    = (fill_active_q && fill_core_q == CORE_ID) || start_q[c];
      assign start[c]   = emit_last && fill_good_q && fill_core_q == CORE_ID;
      assign ld_we_o[c] = emit && fill_core_q == CORE_ID;
    end
  endgenerate

  assign ld_col_o        = fill_col_q;
  assign ld_data_o       = acc_q[LDPC_COLUMN_W-1:0] & column_mask;
  assign ld_start_o      = start_q;
  assign ld_params_o     = start_params_q;

  assign s_axis_tready_o = ready;
  assign hdr_accept_o    = head_beat;
  assign hdr_prof_o      = hdr_prof;
  assign idle_o          = state_q == ST_HEAD && !fill_active_q && start_q == {CORES{1'b0}};

endmodule
