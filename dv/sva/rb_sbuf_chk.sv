// Soft buffer checker
module rb_sbuf_chk #(
    parameter int QUEUE_DEPTH = 2,
    parameter int LEVEL_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sp_wr_valid,
    input logic               sp_tk_valid,
    input logic               dc_rd_req,
    input logic               sb_rd_gnt,
    input logic               sb_rd_valid,
    input logic               sb_tk_valid,
    input logic               ram_write,
    input logic [LEVEL_W-1:0] queue_level,
    input logic               queue_pop
);

  longint unsigned posted;
  longint unsigned written;
  longint unsigned ticket_need[$];
  logic ticket_early;

  // writes posted and written, and the writes each ticket waits for
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted  <= 0;
      written <= 0;
      ticket_need.delete();
      ticket_early <= 1'b0;
    end else begin
      if (sp_wr_valid) posted <= posted + 1;
      if (ram_write) written <= written + 1;
      if (sp_tk_valid) ticket_need.push_back(posted + (sp_wr_valid ? 1 : 0));
      ticket_early <= 1'b0;
      if (sb_tk_valid) begin
        if (ticket_need.size() == 0 || written < ticket_need[0]) ticket_early <= 1'b1;
        if (ticket_need.size() > 0) void'(ticket_need.pop_front());
      end
    end
  end

  // the write queue never overflows
  property p_queue_overflow;
    @(posedge clk) disable iff (!rst_n)
      (sp_wr_valid || sp_tk_valid) && !queue_pop |-> queue_level < LEVEL_W'(QUEUE_DEPTH);
  endproperty

  property p_queue_level;
    @(posedge clk) disable iff (!rst_n) queue_level <= LEVEL_W'(QUEUE_DEPTH);
  endproperty

  // a write waits at most one clock behind the one ahead of it
  property p_write_progress;
    @(posedge clk) disable iff (!rst_n) queue_level != 0 |-> queue_pop;
  endproperty

  // grants only in a clock without a RAM write, data exactly two clocks later
  property p_grant;
    @(posedge clk) disable iff (!rst_n) sb_rd_gnt |-> dc_rd_req && !ram_write;
  endproperty

  property p_read_return;
    @(posedge clk) disable iff (!rst_n) sb_rd_gnt |-> ##2 sb_rd_valid;
  endproperty

  property p_read_once;
    @(posedge clk) disable iff (!rst_n) sb_rd_valid |-> $past(
        sb_rd_gnt, 2
    );
  endproperty

  // tickets never pass the writes posted before them
  property p_ticket_order;
    @(posedge clk) disable iff (!rst_n) !ticket_early;
  endproperty

  a_queue_overflow :
  assert property (p_queue_overflow)
  else $error("soft buffer write queue overflow");

  a_queue_level :
  assert property (p_queue_level)
  else $error("soft buffer write queue level above its depth");

  a_write_progress :
  assert property (p_write_progress)
  else $error("soft buffer write queue stalled");

  a_grant :
  assert property (p_grant)
  else $error("read granted without a request or beside a RAM write");

  a_read_return :
  assert property (p_read_return)
  else $error("read data did not return two clocks after the grant");

  a_read_once :
  assert property (p_read_once)
  else $error("read data returned without a grant two clocks before");

  a_ticket_order :
  assert property (p_ticket_order)
  else $error("ticket left before a write posted ahead of it");

  c_read_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) dc_rd_req && !sb_rd_gnt);

  c_write_and_ticket :
  cover property (@(posedge clk) disable iff (!rst_n) sp_wr_valid && sp_tk_valid);

  c_push_behind :
  cover property (@(posedge clk) disable iff (!rst_n) sp_wr_valid && queue_level != 0);

endmodule
