// Decoder-side model of one lane
module rb_lane_dec #(
    parameter int CHANNELS = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [CHANNELS-1:0] ch_enable,
    input  logic [CHANNELS-1:0] ch_start,
    // descriptors, tickets and aborts
    input  logic                bd_valid,
    input  logic [         4:0] bd_ch,
    input  logic [         3:0] bd_tag,
    input  logic [        10:0] bd_start,
    input  logic [         2:0] bd_count,
    input  logic                tk_valid,
    input  logic [         4:0] tk_ch,
    input  logic [         3:0] tk_tag,
    input  logic                tk_final,
    input  logic                ab_valid,
    input  logic [         4:0] ab_ch,
    input  logic [         3:0] ab_tag,
    input  logic [        10:0] ab_resume,
    // soft buffer reads and free pointers
    output logic                rd_req,
    output logic [         4:0] rd_ch,
    output logic [         7:0] rd_addr,
    input  logic                rd_gnt,
    output logic                free_valid,
    output logic [         4:0] free_ch,
    output logic [        10:0] free_ptr
);

  localparam int ChunkSteps = 256;
  localparam int OverlapSteps = 64;
  localparam int TailSteps = 6;

  // burst descriptors, oldest first
  typedef struct {
    bit [3:0]  tag;
    bit [10:0] start;
    int        count;
    int        issued;
    bit        aborted;
    bit [10:0] resume;
  } burst_t;

  typedef struct {
    int       channel;
    bit [3:0] tag;
    bit       final_chunk;
    int       generation;
  } ticket_t;

  burst_t         bursts          [CHANNELS] [$];
  ticket_t        tickets         [       $];
  int             generation      [CHANNELS];
  int             errors = 0;
  int             chunks = 0;
  int             words = 0;
  int             aborts = 0;

  // chunk being read
  bit             reading;
  int             read_channel;
  int             read_generation;
  int             words_left;
  bit      [10:0] read_step;
  bit      [10:0] free_after;
  bit             pop_after;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR: decoder model: %s", text);
  endfunction

  // True while the channel has a burst, a ticket or a chunk in flight.
  function automatic bit holds(input int channel);
    if (bursts[channel].size() != 0) return 1;
    if (reading && read_channel == channel) return 1;
    foreach (tickets[k]) if (tickets[k].channel == channel) return 1;
    return 0;
  endfunction

  function automatic bit [10:0] round_up_word(input int step);
    return 11'((step + 3) & ~3);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (bursts[c]) bursts[c].delete();
      tickets.delete();
      reading    <= 1'b0;
      rd_req     <= 1'b0;
      rd_ch      <= '0;
      rd_addr    <= '0;
      free_valid <= 1'b0;
      free_ch    <= '0;
      free_ptr   <= '0;
    end else begin
      free_valid <= 1'b0;

      // forget a channel that is started or disabled
      for (int c = 0; c < CHANNELS; c++) begin
        if (ch_start[c] || !ch_enable[c]) begin
          if (bursts[c].size() != 0) bursts[c].delete();
          generation[c]++;
        end
      end

      // take descriptors, aborts and tickets
      if (bd_valid) begin
        burst_t burst;
        burst.tag = bd_tag;
        burst.start = bd_start;
        burst.count = int'(bd_count) + 1;
        burst.issued = 0;
        burst.aborted = 0;
        burst.resume = '0;
        if (bursts[bd_ch].size() >= 2) begin
          fail($sformatf("channel %0d posted a third descriptor", bd_ch));
        end
        bursts[bd_ch].push_back(burst);
      end
      if (ab_valid) begin
        bit found;
        found = 0;
        foreach (bursts[ab_ch][k]) begin
          if (bursts[ab_ch][k].tag == ab_tag && !bursts[ab_ch][k].aborted) begin
            bursts[ab_ch][k].aborted = 1;
            bursts[ab_ch][k].resume = ab_resume;
            found = 1;
          end
        end
        if (!found)
          fail($sformatf("abort of channel %0d tag %0d without its burst", ab_ch, ab_tag));
        aborts++;
      end
      if (tk_valid) begin
        ticket_t ticket;
        ticket.channel = int'(tk_ch);
        ticket.tag = tk_tag;
        ticket.final_chunk = tk_final;
        ticket.generation = generation[tk_ch];
        tickets.push_back(ticket);
      end

      if (reading) begin
        // read one word a grant
        if (rd_req && rd_gnt) begin
          words++;
          words_left = words_left - 1;
          read_step  = read_step + 11'd4;
          rd_addr <= read_step[9:2];
          if (words_left == 0) begin
            rd_req  <= 1'b0;
            reading <= 1'b0;
            if (generation[read_channel] == read_generation) begin
              free_valid <= 1'b1;
              free_ch    <= 5'(read_channel);
              free_ptr   <= free_after;
              if (pop_after) void'(bursts[read_channel].pop_front());
            end
          end
        end
      end else begin
        bit busy;
        busy = 0;

        // release an aborted oldest burst at its resume step
        for (int c = 0; c < CHANNELS && !busy; c++) begin
          if (bursts[c].size() != 0 && bursts[c][0].aborted) begin
            free_valid <= 1'b1;
            free_ch    <= 5'(c);
            free_ptr   <= bursts[c][0].resume;
            void'(bursts[c].pop_front());
            busy = 1;
          end
        end

        // start the chunk of the next ticket
        if (!busy && tickets.size() != 0) begin
          ticket_t ticket;
          ticket = tickets.pop_front();
          if (ticket.generation == generation[ticket.channel]
              && bursts[ticket.channel].size() != 0
              && bursts[ticket.channel][0].tag == ticket.tag
              && !bursts[ticket.channel][0].aborted) begin
            int k;
            int first;
            int last;
            bit final_chunk;
            k = bursts[ticket.channel][0].issued;
            final_chunk = (k == bursts[ticket.channel][0].count - 1);
            if (final_chunk != ticket.final_chunk) begin
              fail($sformatf(
                   "channel %0d chunk %0d of %0d has a ticket with final flag %0d",
                   ticket.channel,
                   k,
                   bursts[ticket.channel][0].count,
                   ticket.final_chunk
                   ));
            end
            first = ChunkSteps * k;
            last = final_chunk ? ChunkSteps * bursts[ticket.channel][0].count + TailSteps
                               : first + ChunkSteps + OverlapSteps;
            bursts[ticket.channel][0].issued = k + 1;
            read_channel = ticket.channel;
            read_generation = ticket.generation;
            read_step = bursts[ticket.channel][0].start + 11'(first);
            words_left = (last - first + 3) / 4;
            free_after = final_chunk ? bursts[ticket.channel][0].start + round_up_word(last) :
                bursts[ticket.channel][0].start + 11'(first + ChunkSteps);
            pop_after = final_chunk;
            reading <= 1'b1;
            rd_req  <= 1'b1;
            rd_ch   <= 5'(ticket.channel);
            rd_addr <= read_step[9:2];
            chunks++;
          end
        end
      end
    end
  end

endmodule
