// Timing recovery checker
module rb_tim_chk #(
    parameter int CHANNELS  = 32,
    parameter int SPACING   = 32,
    parameter int AAF_SPAN  = 1,
    parameter int NCO_SPAN  = 2,
    parameter int STEP_SPAN = 25,
    parameter int MF_SPAN   = 1,
    parameter int HIST_SPAN = 1,
    parameter int INT_SPAN  = 9
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CHANNELS-1:0] enable,
    input logic [CHANNELS-1:0] start,
    input logic [        63:0] epoch,
    // items in and out
    input logic                ig_valid,
    input logic [         4:0] ig_ch,
    input logic                tm_valid,
    input logic [         4:0] tm_ch,
    input logic [         1:0] tm_epoch,
    input logic                tm_phase,
    input logic [        15:0] tm_sym,
    input logic                tm_tseq,
    // seed mailbox
    input logic                seed_post,
    input logic [         4:0] seed_post_ch,
    input logic                seed_take,
    input logic [         4:0] seed_take_ch,
    input logic [CHANNELS-1:0] seed_pend,
    // context RAM ports: anti-alias history, NCO, loop step, matched filter, loop history and integrator
    input logic                aaf_re,
    input logic [         4:0] aaf_raddr,
    input logic                aaf_we,
    input logic [         4:0] aaf_waddr,
    input logic                nco_re,
    input logic [         4:0] nco_raddr,
    input logic                nco_we,
    input logic [         4:0] nco_waddr,
    input logic                step_we,
    input logic [         4:0] step_waddr,
    input logic                mf_re,
    input logic [         4:0] mf_raddr,
    input logic                mf_we,
    input logic [         4:0] mf_waddr,
    input logic                hist_re,
    input logic [         4:0] hist_raddr,
    input logic                hist_we,
    input logic [         4:0] hist_waddr,
    input logic                int_we,
    input logic [         4:0] int_waddr,
    input logic [        33:0] int_wdata,
    // on-time output whose seed toggle differs from the stored on-time output's
    input logic                int_restart
);

  logic [CHANNELS-1:0][15:0] posts;
  logic [CHANNELS-1:0][15:0] takes;
  logic [CHANNELS-1:0] seen;
  logic [CHANNELS-1:0] last_phase;
  logic [CHANNELS-1:0] last_tseq;
  logic [CHANNELS-1:0][15:0] last_sym;
  logic [CHANNELS-1:0][1:0] last_epoch;

  // count posts and consumptions of each seed mailbox since the channel started
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posts <= '0;
      takes <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (start[c]) begin
          posts[c] <= '0;
          takes[c] <= '0;
        end else begin
          if (seed_post && seed_post_ch == 5'(c)) posts[c] <= posts[c] + 1'b1;
          if (seed_take && seed_take_ch == 5'(c)) takes[c] <= takes[c] + 1'b1;
        end
      end
    end
  end

  // remember each channel's last output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (start[c]) begin
          seen[c] <= 1'b0;
        end else if (tm_valid && tm_ch == 5'(c)) begin
          seen[c] <= 1'b1;
          last_phase[c] <= tm_phase;
          last_tseq[c] <= tm_tseq;
          last_sym[c] <= tm_sym;
          last_epoch[c] <= tm_epoch;
        end
      end
    end
  end

  // the step is written by the loop filter and read with the NCO context
  wire step_re = nco_re;
  wire [4:0] step_raddr = nco_raddr;
  wire int_re = hist_re;
  wire [4:0] int_raddr = hist_raddr;

  // every context write goes back to the entry read a fixed span before
  a_aaf_span :
  assert property (@(posedge clk) disable iff (!rst_n) aaf_we |-> $past(
      aaf_re, AAF_SPAN
  ) && $past(
      aaf_raddr, AAF_SPAN
  ) == aaf_waddr)
  else $error("tim: anti-alias history write without its read");

  a_nco_span :
  assert property (@(posedge clk) disable iff (!rst_n) nco_we |-> $past(
      nco_re, NCO_SPAN
  ) && $past(
      nco_raddr, NCO_SPAN
  ) == nco_waddr)
  else $error("tim: NCO context write without its read");

  a_step_span :
  assert property (@(posedge clk) disable iff (!rst_n) step_we |-> $past(
      step_re, STEP_SPAN
  ) && $past(
      step_raddr, STEP_SPAN
  ) == step_waddr)
  else $error("tim: loop step write without its NCO read %0d clocks before", STEP_SPAN);

  a_mf_span :
  assert property (@(posedge clk) disable iff (!rst_n) mf_we |-> $past(
      mf_re, MF_SPAN
  ) && $past(
      mf_raddr, MF_SPAN
  ) == mf_waddr)
  else $error("tim: matched-filter history write without its read");

  a_hist_span :
  assert property (@(posedge clk) disable iff (!rst_n) hist_we |-> $past(
      hist_re, HIST_SPAN
  ) && $past(
      hist_raddr, HIST_SPAN
  ) == hist_waddr)
  else $error("tim: loop history write without its read");

  a_int_span :
  assert property (@(posedge clk) disable iff (!rst_n) int_we |-> $past(
      int_re, INT_SPAN
  ) && $past(
      int_raddr, INT_SPAN
  ) == int_waddr)
  else $error("tim: integrator write without its read");

  // the first on-time output after a seed's move writes the integrator as zero
  a_int_restart :
  assert property (@(posedge clk) disable iff (!rst_n) int_we && $past(
      int_restart, INT_SPAN - 1
  ) |-> int_wdata == '0)
  else $error("tim: integrator not restarted after a seed's move");

  c_int_restart :
  cover property (@(posedge clk) disable iff (!rst_n) int_we && $past(int_restart, INT_SPAN - 1));

  initial begin
    assert (AAF_SPAN < SPACING && NCO_SPAN < SPACING && STEP_SPAN < SPACING && MF_SPAN < SPACING &&
            HIST_SPAN < SPACING && INT_SPAN < SPACING)
    else $error("tim: a context span is not under the spacing");
  end

  generate
    for (genvar c = 0; c < CHANNELS; c++) begin : g_ch
      // spacing of the items in and out
      a_in_spacing :
      assert property (@(posedge clk) disable iff (!rst_n)
        ig_valid && ig_ch == c |=> !(ig_valid && ig_ch == c) [* SPACING-1])
      else $error("tim ch %0d: two input samples within %0d clocks", c, SPACING);

      a_out_spacing :
      assert property (@(posedge clk) disable iff (!rst_n)
        tm_valid && tm_ch == c |=> !(tm_valid && tm_ch == 5'(c)) [* SPACING-1])
      else $error("tim ch %0d: two outputs within %0d clocks", c, SPACING);

      // on-time k, mid k, on-time k+1: no symbol index skipped or repeated
      a_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        tm_valid && tm_ch == c && seen[c] && tm_epoch == last_epoch[c] && !start[c] |->
          tm_phase != last_phase[c] && tm_sym == (tm_phase ? last_sym[c] : last_sym[c] + 16'd1))
      else
        $error(
            "tim ch %0d: output phase %0d sym %0d after phase %0d sym %0d",
            c,
            tm_phase,
            tm_sym,
            last_phase[c],
            last_sym[c]
        );

      // the seed toggle changes only at an on-time output
      a_tseq_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
        tm_valid && tm_ch == c && seen[c] && tm_epoch == last_epoch[c] && !start[c] && tm_tseq != last_tseq[c]
          |-> !tm_phase)
      else $error("tim ch %0d: seed toggle changed inside a symbol pair", c);

      // every timing seed is applied once: never lost, never taken twice
      a_mb_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        (takes[c] <= posts[c]) && (posts[c] - takes[c] <= 16'd1))
      else $error("tim ch %0d: seed mailbox posts %0d takes %0d", c, posts[c], takes[c]);

      a_mb_pending :
      assert property (@(posedge clk) disable iff (!rst_n) seed_pend[c] == (posts[c] != takes[c]))
      else $error("tim ch %0d: seed mailbox flag disagrees with its events", c);

      a_mb_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        seed_post && seed_post_ch == c && seed_take && seed_take_ch == c && !start[c] |=> seed_pend[c])
      else $error("tim ch %0d: seed post lost at a consumption", c);

      c_mb_meet :
      cover property (@(posedge clk) disable iff (!rst_n)
        seed_post && seed_post_ch == c && seed_take && seed_take_ch == 5'(c));
    end
  endgenerate

  c_seed_take :
  cover property (@(posedge clk) disable iff (!rst_n) seed_take);

  wire unused_epoch = &{1'b0, epoch, enable};

endmodule
