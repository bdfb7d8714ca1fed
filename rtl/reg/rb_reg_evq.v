// Statistics event queue
module rb_reg_evq #(
    parameter PORTS = 9,
    parameter PORT_DEPTH = 4,
    parameter QUEUE_DEPTH = 32
) (
    input  wire                clk,
    input  wire                rst_n,
    // event ports, port p at bits p*W+:W
    input  wire [   PORTS-1:0] st_valid_i,
    input  wire [ PORTS*6-1:0] st_ch_i,
    input  wire [ PORTS*4-1:0] st_id_i,
    input  wire [PORTS*16-1:0] st_inc_i,
    // oldest increment, by counter address
    output wire                inc_valid_o,
    output wire [         9:0] inc_addr_o,
    output wire [        15:0] inc_amount_o,
    input  wire                inc_take_i,
    // no event waits in a port FIFO or in the queue
    output wire                idle_o
);

  `include "rb_defs.vh"

  localparam EVENT_W = RB_CH_W + RB_ST_ID_W + RB_ST_INC_W;
  localparam ADDR_W = 10;
  localparam ENTRY_W = ADDR_W + RB_ST_INC_W;
  localparam PORT_W = $clog2(PORTS);
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam QPTR_W = $clog2(QUEUE_DEPTH);
  localparam QCOUNT_W = QPTR_W + 1;
  localparam [QCOUNT_W-1:0] QUEUE_SIZE = QUEUE_DEPTH;
  localparam [PORT_W-1:0] LAST_PORT = PORTS - 1;
  localparam [PORT_W:0] PORT_COUNT = PORTS;
  localparam FILL_W = $clog2(PORT_DEPTH + 1);

  // one small FIFO per port takes events that arrive together
  wire [        PORTS-1:0] port_valid;
  // port_full and port_fill are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        PORTS-1:0] port_full;
  wire [ PORTS*FILL_W-1:0] port_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        PORTS-1:0] port_pop;
  wire [PORTS*EVENT_W-1:0] port_event;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      rb_fifo #(
          .WIDTH(EVENT_W),
          .DEPTH(PORT_DEPTH)
      ) u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .push_i(st_valid_i[p]),
          .push_data_i({
            st_ch_i[p*RB_CH_W+:RB_CH_W],
            st_id_i[p*RB_ST_ID_W+:RB_ST_ID_W],
            st_inc_i[p*RB_ST_INC_W+:RB_ST_INC_W]
          }),
          .pop_i(port_pop[p]),
          .valid_o(port_valid[p]),
          .full_o(port_full[p]),
          .data_o(port_event[p*EVENT_W+:EVENT_W]),
          .count_o(port_fill[p*FILL_W+:FILL_W])
      );
    end
  endgenerate

  // Rotate the requests so that the round-robin start is bit 0. The vectors
  // are padded to every index the port number can hold, so no select runs
  // past the end.
  reg [PORT_W-1:0] start_q;
  wire [PORT_SLOTS+PORTS-2:0] request_twice = {
    {(PORT_SLOTS - PORTS) {1'b0}}, port_valid[PORTS-2:0], port_valid
  };
  wire [PORTS-1:0] request = request_twice[{1'b0, start_q}+:PORTS];

  // find the first two requests after the start
  reg first_found;
  reg second_found;
  reg [PORT_W-1:0] first_pos;
  reg [PORT_W-1:0] second_pos;
  integer i;

  always @* begin
    first_found  = 1'b0;
    second_found = 1'b0;
    first_pos    = {PORT_W{1'b0}};
    second_pos   = {PORT_W{1'b0}};
    for (i = PORTS - 1; i >= 0; i = i - 1) begin
      if (request[i]) begin
        second_found = first_found;
        second_pos   = first_pos;
        first_found  = 1'b1;
        first_pos    = i[PORT_W-1:0];
      end
    end
  end

  // map back to port numbers, which fit in PORT_W bits after the wrap
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PORT_W:0] first_sum = {1'b0, first_pos} + {1'b0, start_q};
  wire [PORT_W:0] second_sum = {1'b0, second_pos} + {1'b0, start_q};
  wire [PORT_W:0] first_wrap = (first_sum >= PORT_COUNT) ? first_sum - PORT_COUNT : first_sum;
  wire [PORT_W:0] second_wrap = (second_sum >= PORT_COUNT) ? second_sum - PORT_COUNT : second_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PORT_W-1:0] first_port = first_wrap[PORT_W-1:0];
  wire [PORT_W-1:0] second_port = second_wrap[PORT_W-1:0];

  // grant as many as the queue has room for, two at most
  reg [QCOUNT_W-1:0] count_q;
  wire [QCOUNT_W-1:0] space = QUEUE_SIZE - count_q;
  wire grant0 = first_found && space != 0;
  wire grant1 = second_found && space > 1;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_pop
      assign port_pop[p] = (grant0 && first_port == p) || (grant1 && second_port == p);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= {PORT_W{1'b0}};
    end else if (grant1) begin
      start_q <= (second_port == LAST_PORT) ? {PORT_W{1'b0}} : second_port + 1'b1;
    end else if (grant0) begin
      start_q <= (first_port == LAST_PORT) ? {PORT_W{1'b0}} : first_port + 1'b1;
    end
  end

  // turn events into counter addresses, channel times ten plus counter
  function [ENTRY_W-1:0] entry;
    input [EVENT_W-1:0] event_word;
    reg [RB_CH_W-1:0] ch;
    reg [RB_ST_ID_W-1:0] id;
    begin
      ch = event_word[RB_ST_INC_W+RB_ST_ID_W+:RB_CH_W];
      id = event_word[RB_ST_INC_W+:RB_ST_ID_W];
      entry[RB_ST_INC_W+:ADDR_W] = {1'b0, ch, 3'b000} + {3'b000, ch, 1'b0} +
          {{(ADDR_W - RB_ST_ID_W) {1'b0}}, id};
      entry[RB_ST_INC_W-1:0] = event_word[RB_ST_INC_W-1:0];
    end
  endfunction

  wire [PORT_SLOTS*EVENT_W-1:0] event_slots = {
    {((PORT_SLOTS - PORTS) * EVENT_W) {1'b0}}, port_event
  };
  wire [ENTRY_W-1:0] first_entry = entry(event_slots[first_port*EVENT_W+:EVENT_W]);
  wire [ENTRY_W-1:0] second_entry = entry(event_slots[second_port*EVENT_W+:EVENT_W]);

  // increment queue, two pushes and one pop a clock
  reg [ENTRY_W-1:0] queue_q[0:QUEUE_DEPTH-1];
  reg [QPTR_W-1:0] write_q;
  reg [QPTR_W-1:0] read_q;
  wire [QPTR_W-1:0] write_second = write_q + 1'b1;
  wire [QCOUNT_W-1:0] pushes = {{(QCOUNT_W - 1) {1'b0}}, grant0} + {{(QCOUNT_W - 1) {1'b0}}, grant1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= {QPTR_W{1'b0}};
      read_q  <= {QPTR_W{1'b0}};
      count_q <= {QCOUNT_W{1'b0}};
    end else begin
      write_q <= write_q + pushes[QPTR_W-1:0];
      if (inc_take_i) begin
        read_q <= read_q + 1'b1;
      end
      count_q <= count_q + pushes - {{(QCOUNT_W - 1) {1'b0}}, inc_take_i};
    end
  end

  always @(posedge clk) begin
    if (grant0) begin
      queue_q[write_q] <= first_entry;
    end
    if (grant1) begin
      queue_q[write_second] <= second_entry;
    end
  end

  assign idle_o       = !(|port_valid) && count_q == 0;
  assign inc_valid_o  = count_q != 0;
  assign inc_addr_o   = queue_q[read_q][RB_ST_INC_W+:ADDR_W];
  assign inc_amount_o = queue_q[read_q][RB_ST_INC_W-1:0];

endmodule
