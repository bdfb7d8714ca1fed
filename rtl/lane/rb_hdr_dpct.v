// Depuncturer step
module rb_hdr_dpct (
    input  wire [11:0] dp_step_i,
    input  wire        dp_bit_i,
    input  wire [ 2:0] dp_phase_i,
    input  wire [12:0] dp_left_i,
    input  wire [ 2:0] dp_count_i,
    input  wire [ 3:0] dp_period_i,
    input  wire [15:0] dp_mask_i,
    output wire [11:0] dp_next_step_o,
    output wire        dp_next_bit_o,
    output wire [ 2:0] dp_next_phase_o,
    output wire        dp_last_o,
    output wire        dp_word_done_o,
    output wire        dp_chunk_o,
    output wire [ 2:0] dp_slot_o
);

  `include "rb_defs.vh"

  localparam STEP_W = 12;
  localparam PHASE_W = 3;
  localparam PERIOD_W = 4;
  localparam MESSAGES_W = RB_MSG_IDX_W + 1;
  localparam [STEP_W-1:0] CHUNK_READY = RB_CHUNK + RB_OVERLAP - 1;
  localparam [STEP_W-1:0] FINAL_READY = 2 * RB_CHUNK - CHUNK_READY;

  // The symbol fills c0 or c1 of the step; a step is done after its kept c1, or
  // after its c0 when c1 is punctured.
  wire [PHASE_W:0] c1_index = {dp_phase_i, 1'b1};
  wire keep_c1 = dp_mask_i[c1_index];
  wire step_done = dp_bit_i || !keep_c1;
  wire [PERIOD_W-1:0] phase_up = {1'b0, dp_phase_i} + 1'b1;
  wire [PHASE_W-1:0] next_phase = (phase_up >= dp_period_i) ? {PHASE_W{1'b0}} :
      phase_up[PHASE_W-1:0];
  wire [PHASE_W:0] next_c0_index = {next_phase, 1'b0};

  // Step 256k + 319 completes the data of non-final chunk k.
  wire [MESSAGES_W-1:0] messages = {1'b0, dp_count_i} + 1'b1;
  wire [STEP_W-1:0] burst_chunks = {messages, 8'd0};
  wire chunk_end = (dp_step_i[7:0] == CHUNK_READY[7:0]) && (dp_step_i >= CHUNK_READY) &&
      ((dp_step_i + FINAL_READY) <= burst_chunks);

  wire last = dp_left_i == {{12{1'b0}}, 1'b1};

  assign dp_next_step_o  = step_done ? dp_step_i + 1'b1 : dp_step_i;
  assign dp_next_bit_o   = step_done ? !dp_mask_i[next_c0_index] : 1'b1;
  assign dp_next_phase_o = step_done ? next_phase : dp_phase_i;
  assign dp_last_o       = last;
  assign dp_word_done_o  = step_done && ((dp_step_i[1:0] == 2'b11) || last);
  assign dp_chunk_o      = step_done && chunk_end;
  assign dp_slot_o       = {dp_step_i[1:0], dp_bit_i};

endmodule
