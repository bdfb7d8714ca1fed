// Register block checker
module rb_reg_chk #(
    parameter int PORTS = 9,
    parameter int QUEUE_DEPTH = 32,
    parameter int EVENT_W = 26,
    // longest run of clocks with a statistics event waiting, see the design guide
    parameter int BUSY_LIMIT = 1024
) (
    input logic                    clk,
    input logic                    rst_n,
    // APB
    input logic                    psel,
    input logic                    penable,
    input logic                    pready,
    input logic                    acc_stat,
    input logic                    acc_write,
    input logic                    stat_issue,
    input logic                    stat_answer,
    input logic                    sweep,
    // statistics events and their queues
    input logic [       PORTS-1:0] st_valid,
    input logic [    PORTS*16-1:0] st_inc,
    input logic [        PORTS-1:0] port_full,
    input logic [     PORTS*16-1:0] port_take,
    input logic [        PORTS-1:0] port_pop,
    input logic [PORTS*EVENT_W-1:0] port_event,
    input logic [              5:0] queue_count,
    input logic                     inc_valid,
    input logic                     inc_take,
    input logic [             15:0] inc_amount,
    input logic                    read_inc,
    input logic [            15:0] read_amount,
    input logic                    update_inc,
    input logic [            15:0] update_amount,
    input logic                    idle,
    // interrupts, channels and ring
    input logic [             6:0] irq_status,
    input logic [             6:0] irq_enable,
    input logic                    irq,
    input logic [            63:0] ch_enable,
    input logic [            63:0] ch_start,
    input logic [           127:0] ch_epoch,
    input logic                    ring_enable,
    input logic                    ring_start,
    input logic                    ring_idle
);

  longint events_in;
  longint events_done;
  longint pending;
  longint arriving;
  longint port_held[PORTS];
  longint queue_held;
  longint granted;
  logic   delivered;
  int     busy_run;

  // sum the increments posted at the ports and those written
  always_comb begin
    arriving = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (st_valid[p]) arriving += longint'(st_inc[p*16+:16]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_in   <= 0;
      events_done <= 0;
    end else begin
      events_in   <= events_in + arriving;
      events_done <= events_done + (update_inc ? longint'(update_amount) : 0);
    end
  end

  // Track the amounts held in each port and in the queue. A port takes what it sums, so an event
  // folded into another port's sums counts there.
  always_comb begin
    granted = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (port_pop[p]) granted += longint'(port_event[p*EVENT_W+:16]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (port_held[p]) port_held[p] <= 0;
      queue_held <= 0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        port_held[p] <= port_held[p] + longint'(port_take[p*16+:16]) -
            (port_pop[p] ? longint'(port_event[p*EVENT_W+:16]) : 0);
      end
      queue_held <= queue_held + granted - (inc_take ? longint'(inc_amount) : 0);
    end
  end

  // increments held between the ports and the counter write
  always_comb begin
    pending = queue_held + (read_inc ? longint'(read_amount) : 0) +
        (update_inc ? longint'(update_amount) : 0);
    for (int p = 0; p < PORTS; p++) pending += port_held[p];
  end

  // nothing held in a port or in the queue
  always_comb begin
    delivered = queue_held == 0;
    for (int p = 0; p < PORTS; p++) if (port_held[p] != 0) delivered = 1'b0;
  end

  // count the clocks since the ports and the queue were last empty
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_run <= 0;
    end else begin
      busy_run <= idle ? 0 : busy_run + 1;
    end
  end

  // no statistics increment is lost or counted twice
  property p_events;
    @(posedge clk) disable iff (!rst_n) events_in - events_done == pending;
  endproperty

  // Every waiting event is counted within BUSY_LIMIT clocks. The summing
  // ports rely on it, because a lane posts the same counter of one channel at
  // most once in 2,048 clocks.
  property p_busy_bound;
    @(posedge clk) disable iff (!rst_n) busy_run <= BUSY_LIMIT;
  endproperty

  // Ports and queue that show no event hold no amount, so a sum or FIFO entry that was
  // overwritten or dropped inside a port is found at the next idle clock.
  property p_idle_empty;
    @(posedge clk) disable iff (!rst_n) idle |-> delivered;
  endproperty

  property p_port_room;
    @(posedge clk) disable iff (!rst_n) (st_valid & port_full) == '0;
  endproperty

  property p_queue_bound;
    @(posedge clk) disable iff (!rst_n) int'(queue_count) <= QUEUE_DEPTH;
  endproperty

  property p_take;
    @(posedge clk) disable iff (!rst_n) inc_take |-> inc_valid && !sweep && !stat_issue;
  endproperty

  // APB completer behaviour
  property p_ready_reset;
    @(posedge clk) !rst_n |=> !pready;
  endproperty

  property p_ready_sweep;
    @(posedge clk) disable iff (!rst_n) sweep |-> !pready;
  endproperty

  property p_issue_once;
    @(posedge clk) disable iff (!rst_n) stat_issue && !pready |=> !stat_issue;
  endproperty

  property p_read_answered;
    @(posedge clk) disable iff (!rst_n)
      psel && penable && pready && acc_stat && !acc_write |-> stat_answer;
  endproperty

  property p_write_issued;
    @(posedge clk) disable iff (!rst_n)
      psel && penable && pready && acc_stat && acc_write |-> stat_issue;
  endproperty

  // interrupt output
  property p_irq;
    @(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable);
  endproperty

  // channel start on a rise of enable, epoch step on a fall
  property p_start;
    @(posedge clk) disable iff (!rst_n) ##1 ch_start == (ch_enable & ~$past(
        ch_enable
    ));
  endproperty

  // ring restarts only from idle
  property p_ring_start;
    @(posedge clk) disable iff (!rst_n) ring_start |-> ring_enable && $past(
        ring_idle && !ring_enable
    );
  endproperty

  property p_ring_rise;
    @(posedge clk) disable iff (!rst_n) $rose(
        ring_enable
    ) |-> ring_start;
  endproperty

  genvar c;
  generate
    for (c = 0; c < 64; c++) begin : g_epoch
      a_epoch :
      assert property (@(posedge clk) disable iff (!rst_n) ##1 ch_epoch[c*2+:2] == $past(
          ch_epoch[c*2+:2]
      ) + ($fell(
          ch_enable[c]
      ) ? 2'd1 : 2'd0))
      else $error("epoch of channel %0d did not follow its enable", c);
    end
  endgenerate

  a_events :
  assert property (p_events)
  else
    $error("statistics increments: %0d in, %0d counted, %0d held", events_in, events_done, pending);

  a_idle_empty :
  assert property (p_idle_empty)
  else $error("statistics ports and queue idle with %0d of increments held", pending);

  a_port_room :
  assert property (p_port_room)
  else $error("statistics event lost at a full port FIFO or sum: ports %b", st_valid & port_full);

  a_busy_bound :
  assert property (p_busy_bound)
  else $error("statistics events waited over %0d clocks", BUSY_LIMIT);

  a_queue_bound :
  assert property (p_queue_bound)
  else $error("increment queue count %0d", queue_count);

  a_take :
  assert property (p_take)
  else $error("increment taken from an empty queue or beside an access");

  a_ready_reset :
  assert property (p_ready_reset)
  else $error("pready high in reset");

  a_ready_sweep :
  assert property (p_ready_sweep)
  else $error("pready high during the statistics sweep");

  a_issue_once :
  assert property (p_issue_once)
  else $error("counter access issued twice in one transfer");

  a_read_answered :
  assert property (p_read_answered)
  else $error("counter read completed before its answer");

  a_write_issued :
  assert property (p_write_issued)
  else $error("counter clear completed without its operation");

  a_irq :
  assert property (p_irq)
  else $error("irq does not match IRQ_STATUS and IRQ_ENABLE");

  a_start :
  assert property (p_start)
  else $error("channel start pulse does not match the enable rise");

  a_ring_start :
  assert property (p_ring_start)
  else $error("ring start while not idle or already enabled");

  a_ring_rise :
  assert property (p_ring_rise)
  else $error("ring enabled without a start pulse");

  c_two_grants :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(st_valid) > 2);

  c_queue_busy :
  cover property (@(posedge clk) disable iff (!rst_n) int'(queue_count) > QUEUE_DEPTH / 2);

  c_ports_busy :
  cover property (@(posedge clk) disable iff (!rst_n) pending > 32);

  c_access_wait :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && acc_stat && !pready);

endmodule
