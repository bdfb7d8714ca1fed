// Statistics event queue
module rb_reg_evq #(
    parameter PORTS = 9,
    parameter PORT_DEPTH = 4,
    parameter QUEUE_DEPTH = 32,
    // counters that a port keeps as per-channel sums (bit 16*p+k for
    // counter k) instead of a FIFO, and the width of its sums
    parameter [PORTS*16-1:0] SUM_IDS = {(PORTS * 16) {1'b0}},
    parameter [PORTS*4-1:0] SUM_W = {(PORTS * 4) {1'b0}},
    // lanes whose channels a summing port carries, bit 2*p+l for lane l
    parameter [PORTS*2-1:0] SUM_LANES = {(PORTS * 2) {1'b1}},
    // events of FOLD_IDS posted at summing port FOLD_SRC go into the sums of summing port
    // FOLD_DST, PORTS for none
    parameter FOLD_SRC = PORTS,
    parameter FOLD_DST = PORTS,
    parameter [15:0] FOLD_IDS = 16'd0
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
  localparam IDS = 1 << RB_ST_ID_W;
  localparam SLOTS = RB_NUM_CH * IDS;

  // Each port holds its events in a small FIFO, or in one sum per channel
  // and counter where a burst of events can outrun the FIFO.
  wire [        PORTS-1:0] port_valid;
  // port_full is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        PORTS-1:0] port_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        PORTS-1:0] port_pop;
  wire [PORTS*EVENT_W-1:0] port_event;
  wire [        PORTS-1:0] port_waiting;
  // port_take is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     PORTS*16-1:0] port_take;
  /* verilator lint_on UNUSEDSIGNAL */

  // pick out the events that another port sums
  wire                     fold_valid;
  wire [      RB_CH_W-1:0] fold_ch;
  wire [   RB_ST_ID_W-1:0] fold_id;
  wire [  RB_ST_INC_W-1:0] fold_inc;
  wire [        SLOTS-1:0] fold_overflow;

  generate
    if (FOLD_SRC < PORTS && FOLD_DST < PORTS) begin : g_fold
      assign fold_id    = st_id_i[FOLD_SRC*RB_ST_ID_W+:RB_ST_ID_W];
      assign fold_valid = st_valid_i[FOLD_SRC] && FOLD_IDS[fold_id];
      assign fold_ch    = st_ch_i[FOLD_SRC*RB_CH_W+:RB_CH_W];
      assign fold_inc   = st_inc_i[FOLD_SRC*RB_ST_INC_W+:RB_ST_INC_W];
    end else begin : g_no_fold
      assign fold_id       = {RB_ST_ID_W{1'b0}};
      assign fold_valid    = 1'b0;
      assign fold_ch       = {RB_CH_W{1'b0}};
      assign fold_inc      = {RB_ST_INC_W{1'b0}};
      assign fold_overflow = {SLOTS{1'b0}};
    end
  endgenerate

  genvar p;
  genvar c;
  genvar k;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [RB_CH_W-1:0] in_ch = st_ch_i[p*RB_CH_W+:RB_CH_W];
      wire [RB_ST_ID_W-1:0] in_id = st_id_i[p*RB_ST_ID_W+:RB_ST_ID_W];
      wire [RB_ST_INC_W-1:0] in_inc = st_inc_i[p*RB_ST_INC_W+:RB_ST_INC_W];
      wire in_own = st_valid_i[p] && !(p == FOLD_SRC && fold_valid);
      wire fold_in = p == FOLD_DST && fold_valid;

      // amount taken in this clock, with the folded events moved to the port that sums them
      assign port_take[p*16+:16] = (in_own ? in_inc : 16'd0) + (fold_in ? fold_inc : 16'd0);

      if (SUM_IDS[p*16+:16] == 16'd0) begin : g_fifo
        // fill unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire [$clog2(PORT_DEPTH + 1)-1:0] fill;
        /* verilator lint_on UNUSEDSIGNAL */

        rb_fifo #(
            .WIDTH(EVENT_W),
            .DEPTH(PORT_DEPTH)
        ) u_fifo (
            .clk(clk),
            .rst_n(rst_n),
            .push_i(st_valid_i[p]),
            .push_data_i({in_ch, in_id, in_inc}),
            .pop_i(port_pop[p]),
            .valid_o(port_valid[p]),
            .full_o(port_full[p]),
            .data_o(port_event[p*EVENT_W+:EVENT_W]),
            .count_o(fill)
        );

        assign port_waiting[p] = port_valid[p];
      end else begin : g_sum
        localparam [31:0] W = {28'd0, SUM_W[p*4+:4]};

        // one sum per channel and counter, zero for a counter the port never posts
        wire [     SLOTS-1:0] live;
        wire [         W-1:0] sums                     [0:SLOTS-1];
        wire [     SLOTS-1:0] overflow;
        wire                  load;
        wire [   RB_CH_W-1:0] pick_ch;
        wire [RB_ST_ID_W-1:0] pick_id;
        wire                  in_wide = |(in_inc >> W);

        for (c = 0; c < RB_NUM_CH; c = c + 1) begin : g_ch
          for (k = 0; k < IDS; k = k + 1) begin : g_id
            localparam S = c * IDS + k;
            localparam [RB_CH_W-1:0] CH = c;
            localparam [RB_ST_ID_W-1:0] ID = k;

            localparam FOLD_HERE = (p == FOLD_DST) && FOLD_IDS[k];

            wire arrive = in_own && in_ch == CH && in_id == ID;

            if (SUM_IDS[p*16+k] && SUM_LANES[p*2+c/RB_LANE_CH]) begin : g_slot
              reg [W-1:0] sum_q;
              wire fold_arrive = FOLD_HERE && fold_valid && fold_ch == CH && fold_id == ID;
              wire leave = load && pick_ch == CH && pick_id == ID;
              wire [W-1:0] base = leave ? {W{1'b0}} : sum_q;
              wire [W+1:0] total = {2'b00, base} + {2'b00, arrive ? in_inc[W-1:0] : {W{1'b0}}} +
                  {2'b00, fold_arrive ? fold_inc[W-1:0] : {W{1'b0}}};

              always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                  sum_q <= {W{1'b0}};
                end else begin
                  sum_q <= total[W-1:0];
                end
              end

              wire carry = total[W+1:W] != 2'b00;

              assign live[S]     = sum_q != {W{1'b0}};
              assign sums[S]     = sum_q;
              assign overflow[S] = arrive && (in_wide || carry);
              if (p == FOLD_DST) begin : g_fold_room
                assign fold_overflow[S] = fold_arrive && ((|(fold_inc >> W)) || carry);
              end
            end else begin : g_none
              assign live[S]     = 1'b0;
              assign sums[S]     = {W{1'b0}};
              assign overflow[S] = arrive;
              if (p == FOLD_DST) begin : g_fold_room
                assign fold_overflow[S] = FOLD_HERE && fold_valid && fold_ch == CH && fold_id == ID;
              end
            end
          end
        end

        // pick the lowest channel with a sum, then its lowest counter
        reg     [ RB_NUM_CH-1:0] live_ch;
        reg                      pick_found;
        reg     [   RB_CH_W-1:0] first_ch;
        reg     [       IDS-1:0] ch_live;
        reg     [RB_ST_ID_W-1:0] first_id;
        integer                  n;

        always @* begin
          pick_found = 1'b0;
          first_ch   = {RB_CH_W{1'b0}};
          for (n = RB_NUM_CH - 1; n >= 0; n = n - 1) begin
            live_ch[n] = |live[n*IDS+:IDS];
            if (live_ch[n]) begin
              pick_found = 1'b1;
              first_ch   = n[RB_CH_W-1:0];
            end
          end
          ch_live  = live[first_ch*IDS+:IDS];
          first_id = {RB_ST_ID_W{1'b0}};
          for (n = IDS - 1; n >= 0; n = n - 1) begin
            if (ch_live[n]) begin
              first_id = n[RB_ST_ID_W-1:0];
            end
          end
        end

        assign pick_ch = first_ch;
        assign pick_id = first_id;

        wire [W-1:0] pick_sum = sums[{first_ch, first_id}];

        // A two-entry FIFO takes the picked sum, and the sum clears in the same
        // clock, so that an event that arrives then starts a new sum. The FIFO
        // takes a pick only when it is not full, so no clear waits for a grant.
        wire head_full;
        // fill unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire [1:0] head_fill;
        /* verilator lint_on UNUSEDSIGNAL */

        assign load = pick_found && !head_full;

        rb_fifo #(
            .WIDTH(EVENT_W),
            .DEPTH(2)
        ) u_head (
            .clk(clk),
            .rst_n(rst_n),
            .push_i(load),
            .push_data_i({first_ch, first_id, {(RB_ST_INC_W - W) {1'b0}}, pick_sum}),
            .pop_i(port_pop[p]),
            .valid_o(port_valid[p]),
            .full_o(head_full),
            .data_o(port_event[p*EVENT_W+:EVENT_W]),
            .count_o(head_fill)
        );

        assign port_waiting[p] = port_valid[p] || pick_found;

        // A folded event that its sum cannot take is charged to the port that posted it.
        if (p == FOLD_SRC) begin : g_fold_full
          assign port_full[p] = (|overflow) || (|fold_overflow);
        end else begin : g_own_full
          assign port_full[p] = |overflow;
        end
      end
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

  assign idle_o       = !(|port_waiting) && count_q == 0;
  assign inc_valid_o  = count_q != 0;
  assign inc_addr_o   = queue_q[read_q][RB_ST_INC_W+:ADDR_W];
  assign inc_amount_o = queue_q[read_q][RB_ST_INC_W-1:0];

endmodule
