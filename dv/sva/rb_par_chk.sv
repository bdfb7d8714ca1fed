// Parity unit checker
module rb_par_chk #(
    parameter int OUT_DEPTH = 2,
    parameter int ITEM_W = 440,
    parameter int BEATS = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic [      63:0] ch_enable,
    // decoder stream
    input logic              dc_valid,
    input logic              dc_ready,
    input logic              dc_first,
    input logic              dc_last,
    input logic              dc_abort,
    input logic              dc_killed,
    input logic              dc_final,
    input logic [       5:0] dc_ch,
    input logic [       3:0] dc_tag,
    input logic [      48:0] dc_payload,
    // output queue
    input logic              pa_valid,
    input logic              pa_ready,
    input logic              pa_abort,
    input logic              pa_killed,
    input logic              pa_final,
    input logic [       5:0] pa_ch,
    input logic [       3:0] pa_tag,
    input logic [ITEM_W-1:0] out_item,
    input logic [       1:0] held,
    input logic [       1:0] out_count,
    input logic              out_push,
    // internal alignment
    input logic              in_message_end,
    input logic              errors_valid,
    input logic              crc_valid,
    input logic              last_valid,
    input logic              last_abort,
    input logic              look_valid,
    input logic [       5:0] look_ch,
    input logic              info_found,
    input logic              look_write_clash,
    // counting, alarm and statistics
    input logic              count_valid,
    input logic              count_fail,
    input logic              alarm_set,
    input logic [       2:0] st_valid,
    input logic              alarm_set_out,
    input logic [      63:0] busy
);

  typedef struct packed {
    logic        is_abort;
    logic [5:0]  ch;
    logic [3:0]  tag;
    logic        killed;
    logic        final_message;
    logic [31:0] disabled_at;
  } item_id_t;

  int              beat;
  item_id_t        expected       [ $];
  logic            killed_out;
  logic            killed_look;
  logic     [31:0] disabled_clocks[64];

  // count every channel's disabled clocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 64; c++) disabled_clocks[c] <= '0;
    end else begin
      for (int c = 0; c < 64; c++) disabled_clocks[c] <= disabled_clocks[c] + 32'(!ch_enable[c]);
    end
  end

  // A message enters killed if the decoder marked it or its channel is disabled in the clock its
  // last beat is accepted, and any later disabled clock kills it too.
  always_comb begin
    killed_out  = 1'b0;
    killed_look = 1'b0;
    if (expected.size() != 0) begin
      killed_out = !expected[0].is_abort && (expected[0].killed ||
          disabled_clocks[expected[0].ch] != expected[0].disabled_at || !ch_enable[expected[0].ch]);
      killed_look = expected[$].killed ||
          disabled_clocks[expected[$].ch] != expected[$].disabled_at;
    end
  end

  // count the beats of the message in progress
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= 0;
    end else if (dc_valid && dc_ready && !dc_abort) begin
      beat <= dc_last ? 0 : beat + 1;
    end
  end

  // Items leave in the order their last beat or abort marker entered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pa_valid && pa_ready) begin
        a_item_known :
        assert (expected.size() != 0)
        else $error("parity item left with none accepted");
        if (expected.size() != 0) begin
          a_item_order :
          assert (expected[0].is_abort == pa_abort && expected[0].ch == pa_ch &&
                  expected[0].tag == pa_tag && expected[0].final_message == pa_final)
          else
            $error(
                "parity item out of order: ch %0d tag %0d abort %0b final %0b, expected ch %0d tag %0d abort %0b final %0b",
                pa_ch,
                pa_tag,
                pa_abort,
                pa_final,
                expected[0].ch,
                expected[0].tag,
                expected[0].is_abort,
                expected[0].final_message
            );
          expected.delete(0);
        end
      end
      if (dc_valid && dc_ready && (dc_last || dc_abort)) begin
        expected.push_back('{is_abort: dc_abort, ch: dc_ch, tag: dc_tag,
                           killed: !dc_abort && (dc_killed || !ch_enable[dc_ch]),
                           final_message: !dc_abort && dc_final,
                           disabled_at: disabled_clocks[dc_ch] + 32'(!ch_enable[dc_ch])});
      end
    end
  end

  // decoder stream holds under back-pressure
  property p_dc_hold;
    @(posedge clk) disable iff (!rst_n) dc_valid && !dc_ready |=> dc_valid && $stable(
        {dc_first, dc_last, dc_abort, dc_final, dc_ch, dc_tag, dc_payload}
    );
  endproperty

  // 32 beats a message, first and last marked, no abort marker inside one;
  // an abort marker may carry either flag
  property p_first;
    @(posedge clk) disable iff (!rst_n)
      dc_valid && !dc_abort |-> dc_first == (beat == 0) && dc_last == (beat == BEATS - 1);
  endproperty

  property p_abort_between;
    @(posedge clk) disable iff (!rst_n) dc_valid && dc_abort |-> beat == 0;
  endproperty

  // output item holds under back-pressure
  property p_pa_hold;
    @(posedge clk) disable iff (!rst_n) pa_valid && !pa_ready |=> pa_valid && $stable(
        out_item
    );
  endproperty

  // every held item has a queue slot
  property p_held;
    @(posedge clk) disable iff (!rst_n) int'(held) <= OUT_DEPTH && out_count <= held;
  endproperty

  property p_ready_room;
    @(posedge clk) disable iff (!rst_n) dc_ready |-> int'(held) < OUT_DEPTH;
  endproperty

  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) out_push |-> int'(out_count) < OUT_DEPTH;
  endproperty

  property p_ready_reset;
    @(posedge clk) !rst_n |=> !dc_ready && !pa_valid;
  endproperty

  // results meet their item in the last stage
  property p_crc_aligned;
    @(posedge clk) disable iff (!rst_n) crc_valid == (last_valid && !last_abort);
  endproperty

  property p_errors_aligned;
    @(posedge clk) disable iff (!rst_n) in_message_end |-> ##2 errors_valid;
  endproperty

  // A live message finds its burst information. A killed one may have lost it to the start of
  // a new enable.
  property p_info_found;
    @(posedge clk) disable iff (!rst_n)
      look_valid && ch_enable[look_ch] && !killed_look |-> ##2 info_found;
  endproperty

  // the mark follows the shadow while the item waits, so it can rise but never fall
  property p_killed;
    @(posedge clk) disable iff (!rst_n) pa_valid |-> pa_killed == killed_out;
  endproperty

  property p_info_clash;
    @(posedge clk) disable iff (!rst_n) look_valid |-> !look_write_clash;
  endproperty

  // The alarm windows rely on counted messages at least 32 clocks apart.
  property p_count_spacing;
    @(posedge clk) disable iff (!rst_n) count_valid |=> !count_valid [* BEATS - 1];
  endproperty

  property p_alarm_cause;
    @(posedge clk) disable iff (!rst_n) alarm_set |-> count_valid && count_fail;
  endproperty

  property p_alarm_out;
    @(posedge clk) disable iff (!rst_n) alarm_set |=> alarm_set_out;
  endproperty

  property p_stats;
    @(posedge clk) disable iff (!rst_n) count_valid |=> st_valid[0] && st_valid[1] == $past(
        count_fail
    );
  endproperty

  property p_stats_errors;
    @(posedge clk) disable iff (!rst_n) st_valid[2] |-> st_valid[0];
  endproperty

  property p_stats_message;
    @(posedge clk) disable iff (!rst_n) st_valid[0] == $past(
        count_valid
    );
  endproperty

  // a channel reads busy while any item of it is inside
  property p_busy_out;
    @(posedge clk) disable iff (!rst_n) pa_valid |-> busy[pa_ch];
  endproperty

  property p_busy_in;
    @(posedge clk) disable iff (!rst_n) dc_valid && dc_ready && (dc_first || dc_abort) |=> busy[$past(
        dc_ch
    )];
  endproperty

  a_dc_hold :
  assert property (p_dc_hold)
  else $error("decoder beat changed under back-pressure");

  a_first :
  assert property (p_first)
  else $error("decoder beat %0d: first or last flag out of place", beat);

  a_abort_between :
  assert property (p_abort_between)
  else $error("abort marker inside a message");

  a_pa_hold :
  assert property (p_pa_hold)
  else $error("parity item changed under back-pressure");

  a_held :
  assert property (p_held)
  else $error("parity held count %0d, queue count %0d", held, out_count);

  a_ready_room :
  assert property (p_ready_room)
  else $error("dc_ready with no queue slot");

  a_no_overflow :
  assert property (p_no_overflow)
  else $error("parity output queue overflow");

  a_ready_reset :
  assert property (p_ready_reset)
  else $error("parity handshake active in reset");

  a_crc_aligned :
  assert property (p_crc_aligned)
  else $error("CRC result out of step with its message");

  a_errors_aligned :
  assert property (p_errors_aligned)
  else $error("bit error count out of step with its message");

  a_info_found :
  assert property (p_info_found)
  else $error("no burst information for a message of channel %0d", $past(look_ch, 2));

  a_killed :
  assert property (p_killed)
  else $error("item of channel %0d: killed mark %0b, expected %0b", pa_ch, pa_killed, killed_out);

  a_info_clash :
  assert property (p_info_clash)
  else $error("burst information posted into the slot being read");

  a_count_spacing :
  assert property (p_count_spacing)
  else $error("two counted messages within %0d clocks", BEATS);

  a_alarm_cause :
  assert property (p_alarm_cause)
  else $error("alarm set without a counted failure");

  a_alarm_out :
  assert property (p_alarm_out)
  else $error("alarm set not passed to the register block");

  a_stats :
  assert property (p_stats)
  else $error("statistics events do not match the message");

  a_stats_errors :
  assert property (p_stats_errors)
  else $error("BIT_ERRORS event without a counted message");

  a_stats_message :
  assert property (p_stats_message)
  else $error("MESSAGES event without a counted message");

  a_busy_out :
  assert property (p_busy_out)
  else $error("item of channel %0d leaves while the channel reads idle", pa_ch);

  a_busy_in :
  assert property (p_busy_in)
  else $error("channel not busy after its item entered");

  c_back_pressure :
  cover property (@(posedge clk) disable iff (!rst_n) pa_valid && !pa_ready);

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) dc_valid && !dc_ready);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) pa_valid && pa_ready && pa_abort);

  c_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) alarm_set);

  c_crc_fail :
  cover property (@(posedge clk) disable iff (!rst_n) count_valid && count_fail);

endmodule
