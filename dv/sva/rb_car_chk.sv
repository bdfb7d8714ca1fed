// Carrier loop checker
module rb_car_chk #(
    parameter int CHANNELS = 32,
    parameter int SPACING = 32,
    parameter int HDR_LAST = 31,
    parameter int SET_PAYLOAD = 96,
    parameter int WINDOW_PAIRS = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [CHANNELS-1:0]      start,
    input logic [CHANNELS-1:0][1:0] epoch,
    // matched-filter items
    input logic                     item,
    input logic [         4:0]      item_ch,
    // seed mailbox
    input logic                     post,
    input logic [         4:0]      post_ch,
    input logic [CHANNELS-1:0]      mb_valid,
    input logic                     take,
    input logic [         4:0]      take_ch,
    input logic                     take_stale,
    input logic [        15:0]      take_gap,
    input logic                     burst,
    input logic [         4:0]      burst_ch,
    // carrier items
    input logic                     out,
    input logic [         4:0]      out_ch,
    input logic [         1:0]      out_epoch,
    input logic [        12:0]      out_pos,
    input logic [        31:0]      out_m2,
    input logic [        47:0]      out_m4,
    input logic [         7:0]      out_count
);

  localparam logic [12:0] PosMax = '1;
  localparam logic [12:0] PosLastHeader = 13'(HDR_LAST);
  localparam logic [12:0] PosLastSet = 13'(HDR_LAST + SET_PAYLOAD);
  localparam longint PowerMax = 64'd1 << 23;
  localparam longint FourthMax = 64'd1 << 38;

  logic [CHANNELS-1:0][15:0] posts;
  logic [CHANNELS-1:0][15:0] takes;
  logic [CHANNELS-1:0][5:0] since_item;
  logic [CHANNELS-1:0] seen_item;
  logic [CHANNELS-1:0] in_header;
  logic [CHANNELS-1:0] seen_out;
  logic [CHANNELS-1:0][12:0] last_pos;
  logic [CHANNELS-1:0][7:0] header_count;
  logic [CHANNELS-1:0] header_seen;

  // An item already past the carrier's epoch check when its channel was disabled
  // still leaves after a quick enable. Only items of the channel's current epoch
  // belong to the new burst sequence.
  wire current = out && out_epoch == epoch[out_ch];

  // count posts and consumptions of each mailbox since the channel started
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
          if (post && post_ch == 5'(c)) posts[c] <= posts[c] + 1'b1;
          if (take && take_ch == 5'(c)) takes[c] <= takes[c] + 1'b1;
        end
      end
    end
  end

  // track item spacing, the header window and the carrier positions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_item <= '0;
      seen_item <= '0;
      in_header <= '0;
      seen_out <= '0;
      last_pos <= '0;
      header_count <= '0;
      header_seen <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (item && item_ch == 5'(c)) begin
          since_item[c] <= '0;
          seen_item[c]  <= 1'b1;
        end else if (since_item[c] != '1) begin
          since_item[c] <= since_item[c] + 1'b1;
        end
        if (start[c]) begin
          in_header[c] <= 1'b0;
          seen_out[c] <= 1'b0;
          header_seen[c] <= 1'b0;
        end else begin
          if (current && out_ch == 5'(c) && out_pos == PosLastHeader) begin
            header_count[c] <= out_count;
            header_seen[c]  <= 1'b1;
          end
          if (burst && burst_ch == 5'(c)) in_header[c] <= 1'b1;
          else if (current && out_ch == 5'(c) && out_pos == PosLastHeader) in_header[c] <= 1'b0;
          if (current && out_ch == 5'(c)) begin
            seen_out[c] <= 1'b1;
            last_pos[c] <= out_pos;
          end
        end
      end
    end
  end

  generate
    for (genvar c = 0; c < CHANNELS; c++) begin : g_ch
      // every seed is consumed once: never lost, never taken twice
      a_mb_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        (takes[c] <= posts[c]) && (posts[c] - takes[c] <= 16'd1))
      else $error("car ch %0d: seed mailbox posts %0d takes %0d", c, posts[c], takes[c]);

      a_mb_pending :
      assert property (@(posedge clk) disable iff (!rst_n) mb_valid[c] == (posts[c] != takes[c]))
      else $error("car ch %0d: seed mailbox flag disagrees with its events", c);

      // a post that meets a consumption is kept for the next visit
      a_mb_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        post && post_ch == 5'(c) && take && take_ch == 5'(c) && !start[c] |=> mb_valid[c])
      else $error("car ch %0d: seed post lost at a consumption", c);

      c_mb_meet :
      cover property (@(posedge clk) disable iff (!rst_n)
        post && post_ch == 5'(c) && take && take_ch == 5'(c));
    end
  endgenerate

  // the ingest spacing holds at the carrier input
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    item && seen_item[item_ch] |-> 32'(since_item[item_ch]) >= SPACING - 1)
  else $error("car ch %0d: items %0d clocks apart", item_ch, since_item[item_ch] + 1);

  // the seed reaches the mailbox while the header's first symbol is still in the line
  a_seed_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) take && !take_stale |-> take_gap == '0)
  else $error("car ch %0d: seed %0d symbols too late for the delay line", take_ch, take_gap);

  // no seed while a burst's header is still in the carrier, whose burst information it
  // would replace
  a_seed_header :
  assert property (@(posedge clk) disable iff (!rst_n) post |-> !in_header[post_ch])
  else $error("car ch %0d: seed posted during a header", post_ch);

  // a burst starts only from a seed taken on time
  a_burst_seed :
  assert property (@(posedge clk) disable iff (!rst_n) burst |-> $past(
      take && !take_stale && take_gap == '0
  ) && $past(
      take_ch
  ) == burst_ch)
  else $error("car ch %0d: burst without its seed", burst_ch);

  // positions count up by one from 0 and saturate
  a_pos_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    current && seen_out[out_ch] && out_pos != '0 |->
      out_pos == last_pos[out_ch] + 1'b1 || (out_pos == PosMax && last_pos[out_ch] == PosMax))
  else $error("car ch %0d: position %0d after %0d", out_ch, out_pos, last_pos[out_ch]);

  a_pos_first :
  assert property (@(posedge clk) disable iff (!rst_n) current && !seen_out[out_ch] |-> out_pos == '0)
  else $error("car ch %0d: first item of epoch %0d at position %0d", out_ch, out_epoch, out_pos);

  c_old_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) out && !current);

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out, mb_valid}))
  else $error("car: unknown output valid or mailbox flag");

  // moments leave only at the end of the header and of the record's set
  a_moments_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    out && out_pos != PosLastHeader && out_pos != PosLastSet |->
      out_count == '0 && out_m2 == '0 && out_m4 == '0)
  else $error("car ch %0d: moments at position %0d", out_ch, out_pos);

  a_count_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    out && out_pos == PosLastHeader |-> 32'(out_count) <= HDR_LAST + 1)
  else $error("car ch %0d: %0d header symbols in the moments", out_ch, out_count);

  // The timing move takes effect early in the header, so every payload symbol of the set
  // counts. Of the seeded header symbols, at most the first eight are left out because their
  // filter window reaches back across the move.
  a_count_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    current && out_pos == PosLastSet && header_seen[out_ch] |->
      32'(out_count) >= SET_PAYLOAD &&
      32'(out_count) + WINDOW_PAIRS >= 32'(header_count[out_ch]) + SET_PAYLOAD &&
      32'(out_count) <= 32'(header_count[out_ch]) + SET_PAYLOAD)
  else
    $error(
        "car ch %0d: %0d symbols in the record's set after %0d seeded in the header",
        out_ch,
        out_count,
        header_count[out_ch]
    );

  // the sums stay within what the widths were chosen for
  a_moments_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out |-> 64'(out_m2) <= 64'(out_count) * PowerMax &&
      64'(out_m4) <= 64'(out_count) * FourthMax)
  else $error("car ch %0d: moments beyond their range", out_ch);

  c_burst :
  cover property (@(posedge clk) disable iff (!rst_n) burst);

  c_header_all_seeded :
  cover property (@(posedge clk) disable iff (!rst_n)
    out && out_pos == PosLastHeader && 32'(out_count) == HDR_LAST + 1);

  c_header_part_seeded :
  cover property (@(posedge clk) disable iff (!rst_n)
    out && out_pos == PosLastHeader && 32'(out_count) <= HDR_LAST);

  c_set_end :
  cover property (@(posedge clk) disable iff (!rst_n) out && out_pos == PosLastSet);

  c_header_end :
  cover property (@(posedge clk) disable iff (!rst_n) out && out_pos == PosLastHeader);

endmodule
