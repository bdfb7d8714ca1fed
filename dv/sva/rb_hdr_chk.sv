// Header and soft path checker
module rb_hdr_chk #(
    parameter int CHANNELS = 32,
    parameter int READY_BOUND = 64,
    parameter int LAUNCH_DELAY = 2,
    parameter int BUF_STEPS = 1024,
    parameter int SPACING = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CHANNELS-1:0] start,
    input logic [CHANNELS-1:0] enable,
    // header results
    input logic                launch,
    input logic [         4:0] launch_ch,
    input logic                res_post,
    input logic [         4:0] res_post_ch,
    input logic                res_take,
    input logic [         4:0] res_take_ch,
    input logic                res_event,
    // the record's SNR
    input logic                rec_launch,
    input logic                rec_post,
    input logic [         4:0] rec_post_ch,
    input logic                info_take,
    input logic                pay_event,
    input logic                decoder_valid,
    input logic                snr_valid,
    input logic                pay_step,
    input logic [         2:0] pay_phase,
    input logic [        15:0] pay_mask,
    // soft-buffer traffic
    input logic                wr_valid,
    input logic [         4:0] wr_ch,
    input logic [         7:0] wr_addr,
    input logic                tk_valid,
    input logic [         4:0] tk_ch,
    input logic                bd_valid,
    input logic [         4:0] bd_ch,
    input logic [        10:0] bd_start,
    input logic                ab_valid,
    input logic [         4:0] ab_ch,
    input logic [        10:0] ab_resume,
    input logic                free_valid,
    input logic [         4:0] free_ch,
    input logic [        10:0] free_ptr,
    // detector arm
    input logic                arm_valid,
    input logic [         4:0] arm_ch,
    input logic                arm_abort
);

  // the first payload symbol may enter READY_BOUND clocks after the last header symbol
  localparam int ReadyClocks = READY_BOUND - LAUNCH_DELAY - 1;

  // a channel's next symbol may follow SPACING clocks after the end of the record's set
  localparam int RecordClocks = SPACING - LAUNCH_DELAY - 1;

  logic [CHANNELS-1:0][15:0] posts;
  logic [CHANNELS-1:0][15:0] takes;
  logic [CHANNELS-1:0] waiting;
  logic [CHANNELS-1:0][6:0] age;
  logic [CHANNELS-1:0] rec_waiting;
  logic [CHANNELS-1:0][6:0] rec_age;
  logic [CHANNELS-1:0] waiting_before;
  logic [CHANNELS-1:0] cut;
  logic [CHANNELS-1:0] rec_cut;
  logic [CHANNELS-1:0] rec_waiting_before;

  // the result RAMs are read one clock before an item uses them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_before <= '0;
      rec_waiting_before <= '0;
    end else begin
      waiting_before <= waiting;
      rec_waiting_before <= rec_waiting;
    end
  end
  logic [CHANNELS-1:0] placed;
  logic [CHANNELS-1:0][10:0] next_ptr;
  logic [CHANNELS-1:0][10:0] free;
  logic [10:0] wr_end;
  logic [10:0] wr_fill;

  // count header results written and taken, and time each decode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posts <= '0;
      takes <= '0;
      waiting <= '0;
      age <= '0;
      cut <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (start[c]) begin
          posts[c]   <= '0;
          takes[c]   <= '0;
          waiting[c] <= 1'b0;
          cut[c]     <= 1'b0;
        end else begin
          if (launch && launch_ch == 5'(c)) cut[c] <= 1'b0;
          else if (waiting[c] && !enable[c]) cut[c] <= 1'b1;
          if (res_post && res_post_ch == 5'(c)) posts[c] <= posts[c] + 1'b1;
          if (res_take && res_take_ch == 5'(c)) takes[c] <= takes[c] + 1'b1;
          if (launch && launch_ch == 5'(c)) begin
            waiting[c] <= 1'b1;
            age[c] <= '0;
          end else if (res_post && res_post_ch == 5'(c)) begin
            waiting[c] <= 1'b0;
          end else if (waiting[c] && age[c] != '1) begin
            age[c] <= age[c] + 1'b1;
          end
        end
      end
    end
  end

  // time each record SNR from the end of its set to its write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_waiting <= '0;
      rec_age <= '0;
      rec_cut <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (start[c]) begin
          rec_waiting[c] <= 1'b0;
          rec_cut[c] <= 1'b0;
        end else begin
          if (rec_launch && launch_ch == 5'(c)) rec_cut[c] <= 1'b0;
          else if (rec_waiting[c] && !enable[c]) rec_cut[c] <= 1'b1;
          if (rec_launch && launch_ch == 5'(c)) begin
            rec_waiting[c] <= 1'b1;
            rec_age[c] <= '0;
          end else if (rec_post && rec_post_ch == 5'(c)) begin
            rec_waiting[c] <= 1'b0;
          end else if (rec_waiting[c] && rec_age[c] != '1) begin
            rec_age[c] <= rec_age[c] + 1'b1;
          end
        end
      end
    end
  end

  // follow each channel's write pointer and free pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed <= '0;
      next_ptr <= '0;
      free <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (start[c]) begin
          placed[c] <= 1'b0;
          next_ptr[c] <= '0;
          free[c] <= '0;
        end else begin
          if (bd_valid && bd_ch == 5'(c)) begin
            placed[c]   <= 1'b1;
            next_ptr[c] <= bd_start;
          end else if (wr_valid && wr_ch == 5'(c)) begin
            next_ptr[c] <= next_ptr[c] + 11'd4;
          end
          if (free_valid && free_ch == 5'(c) && (next_ptr[c] - free_ptr) <= 11'(BUF_STEPS)) begin
            free[c] <= free_ptr;
          end
        end
      end
    end
  end

  assign wr_end  = next_ptr[wr_ch] + 11'd4;
  assign wr_fill = wr_end - free[wr_ch];

  generate
    for (genvar c = 0; c < CHANNELS; c++) begin : g_ch
      // The header result and SNR scale are ready before the first payload symbol. A disable
      // while the channel waits may drop the result, so the bound ends there.
      a_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
        waiting[c] && !cut[c] |-> 32'(age[c]) < ReadyClocks)
      else
        $error(
            "hdr ch %0d: header result not ready %0d clocks after the last header symbol",
            c,
            READY_BOUND
        );

      // the record's SNR is written before the channel's next symbol can read it
      a_rec_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
        rec_waiting[c] && !rec_cut[c] |-> 32'(rec_age[c]) < RecordClocks)
      else $error("hdr ch %0d: record SNR not ready %0d clocks after its set", c, SPACING);

      // every result is taken once by the channel's next symbol
      a_res_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        (takes[c] <= posts[c]) && (posts[c] - takes[c] <= 16'd1))
      else $error("hdr ch %0d: results written %0d taken %0d", c, posts[c], takes[c]);
    end
  endgenerate

  a_res_launched :
  assert property (@(posedge clk) disable iff (!rst_n) res_post |-> waiting[res_post_ch])
  else $error("hdr ch %0d: result without a header", res_post_ch);

  a_res_present :
  assert property (@(posedge clk) disable iff (!rst_n) res_take |-> !waiting_before[res_take_ch])
  else $error("hdr ch %0d: payload symbol before its header result", res_take_ch);

  a_rec_launched :
  assert property (@(posedge clk) disable iff (!rst_n) rec_post |-> rec_waiting[rec_post_ch])
  else $error("hdr ch %0d: record SNR without its set", rec_post_ch);

  a_rec_present :
  assert property (@(posedge clk) disable iff (!rst_n) info_take |-> !rec_waiting_before[launch_ch])
  else $error("hdr ch %0d: burst information before the record SNR", launch_ch);

  // a header and a record's set never end in the same item
  a_one_launch :
  assert property (@(posedge clk) disable iff (!rst_n) !(launch && rec_launch))
  else $error("hdr ch %0d: header and record launches in one clock", launch_ch);

  // each header result arms the detector in the same clock
  a_res_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_post |-> arm_valid && arm_ch == res_post_ch)
  else $error("hdr ch %0d: header result without its detector arm", res_post_ch);

  // payload events are aligned with header results and never meet them
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(res_event && pay_event))
  else $error("hdr: header and payload events in one clock");

  // the Hadamard decoder and the SNR path deliver a header's results in one clock
  a_result_align :
  assert property (@(posedge clk) disable iff (!rst_n) decoder_valid == snr_valid)
  else $error("hdr: decoder and SNR results out of step");

  // every step of a burst's pattern keeps at least one of its two bits
  a_step_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    pay_step |-> pay_mask[{pay_phase, 1'b0}] || pay_mask[{pay_phase, 1'b1}])
  else $error("hdr: puncturing pattern with a step that keeps no bit");

  a_arm_payload :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid && !res_post |-> arm_abort)
  else $error("hdr ch %0d: payload arm that is not an abort", arm_ch);

  // words follow each other from the burst's start, within the free space
  a_wr_placed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> placed[wr_ch])
  else $error("hdr ch %0d: word write before any descriptor", wr_ch);

  a_wr_addr :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_addr == next_ptr[wr_ch][9:2])
  else $error("hdr ch %0d: word address %0d, expected %0d", wr_ch, wr_addr, next_ptr[wr_ch][9:2]);

  a_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> {21'd0, wr_fill} <= BUF_STEPS)
  else $error("hdr ch %0d: write past the free space", wr_ch);

  a_ab_resume :
  assert property (@(posedge clk) disable iff (!rst_n) ab_valid |-> ab_resume == next_ptr[ab_ch])
  else $error("hdr ch %0d: resume %0d, write pointer %0d", ab_ch, ab_resume, next_ptr[ab_ch]);

  a_bd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) bd_valid |-> bd_start[1:0] == 2'b00)
  else $error("hdr ch %0d: burst start not a multiple of four steps", bd_ch);

  a_ab_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ab_valid |-> ab_resume[1:0] == 2'b00)
  else $error("hdr ch %0d: resume not a multiple of four steps", ab_ch);

  // a ticket follows the write of its word
  a_tk_after_wr :
  assert property (@(posedge clk) disable iff (!rst_n) tk_valid |-> $past(
      wr_valid
  ) && $past(
      wr_ch
  ) == tk_ch)
  else $error("hdr ch %0d: ticket without its word", tk_ch);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_valid, tk_valid, bd_valid, ab_valid, arm_valid, res_post}
  ))
  else $error("hdr: unknown output valid");

  c_res_take :
  cover property (@(posedge clk) disable iff (!rst_n) res_take);

  c_info_take :
  cover property (@(posedge clk) disable iff (!rst_n) info_take);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) ab_valid);

  c_final_ticket :
  cover property (@(posedge clk) disable iff (!rst_n) tk_valid);

endmodule
