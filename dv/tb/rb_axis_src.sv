// AXI4-Stream sample source
module rb_axis_src
  import rb_tb_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    output logic          tvalid,
    input  logic          tready,
    output logic   [31:0] tdata,
    output logic   [ 7:0] tuser
);

  // lane file contents, one entry per line
  bit                 line_valid          [ $];
  bit          [ 5:0] line_channel        [ $];
  bit          [11:0] line_i              [ $];
  bit          [11:0] line_q              [ $];

  // clock at which each line was accepted, or passed for an empty slot
  longint             accept_clock        [];

  // last acceptance of each channel, for the spacing rule
  localparam int Spacing = 32;
  longint             last_accept         [64];
  int                 spacing_errors = 0;
  int                 stalls = 0;
  longint             early_first_accept = -1;

  int unsigned        random_state = 1;
  int                 gap_percent = 0;
  int                 stall_limit = 20000;
  int                 errors = 0;
  int                 samples = 0;
  int                 lines_done = 0;
  bit                 stop_request = 0;

  initial begin
    restart_spacing();
    tvalid = 1'b0;
    tdata  = '0;
    tuser  = '0;
  end

  // Read a lane file; any line that is not a slot is an error.
  task automatic load(input string path, output bit ok);
    int    fd;
    int    number;
    string line;
    string words[$];
    ok = 1;
    line_valid.delete();
    line_channel.delete();
    line_i.delete();
    line_q.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: lane %0d: cannot open %s", LANE, path);
      ok = 0;
      return;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      longint channel;
      longint i_value;
      longint q_value;
      number++;
      split_words(line, words);
      if (words.size() == 1 && words[0] == "-") begin
        line_valid.push_back(1'b0);
        line_channel.push_back('0);
        line_i.push_back('0);
        line_q.push_back('0);
        continue;
      end
      if (words.size() != 3 || !parse_dec(
              words[0], channel
          ) || !parse_dec(
              words[1], i_value
          ) || !parse_dec(
              words[2], q_value
          ) || channel < 0 || channel > 63 || i_value < -2048 || i_value > 2047 ||
              q_value < -2048 || q_value > 2047) begin
        $display("ERROR: lane %0d: %s line %0d cannot be parsed: %s", LANE, path, number, line);
        ok = 0;
        break;
      end
      line_valid.push_back(1'b1);
      line_channel.push_back(6'(channel));
      line_i.push_back(12'(i_value));
      line_q.push_back(12'(q_value));
    end
    $fclose(fd);
    accept_clock = new[int'(line_count())];
    foreach (accept_clock[n]) accept_clock[n] = -1;
    $display("lane %0d: %0d lines from %s", LANE, line_valid.size(), path);
  endtask

  // Forget the spacing history and the accept clocks, for a new pass after reset.
  function automatic void restart_spacing();
    foreach (last_accept[c]) last_accept[c] = -1;
    foreach (accept_clock[n]) accept_clock[n] = -1;
  endfunction

  // Check that tready was low only where the spacing rule requires it. Samples of the other
  // lane's channels are left out, because the rule says nothing about them, and so is the hold
  // of the first early sample (line -1), which waits for the internal reset release.
  function automatic void check_spacing(input int channel, input longint presented,
                                        input longint accepted, input int line);
    longint previous;
    if (channel / Spacing != LANE) return;
    previous = last_accept[channel];
    if (accepted != presented) stalls++;
    if (previous >= 0 && accepted - previous < longint'(Spacing)) begin
      spacing_errors++;
      if (spacing_errors <= 5) begin
        $display("ERROR: lane %0d: line %0d of channel %0d accepted %0d clocks after the previous one",
                 LANE, line, channel, accepted - previous);
      end
      errors++;
    end
    if ((previous < 0 || presented - previous >= longint'(Spacing)) && accepted != presented
        && line != -1) begin
      spacing_errors++;
      if (spacing_errors <= 5) begin
        $display("ERROR: lane %0d: line %0d of channel %0d held %0d clocks with the spacing met",
                 LANE, line, channel, accepted - presented);
      end
      errors++;
    end
    last_accept[channel] = accepted;
  endfunction

  // Present samples of this lane's channels in turn from the first clock, while they are
  // still disabled, to exercise the lane in the first clocks after reset.
  task automatic play_early(input int count);
    longint presented;
    for (int n = 0; n < count; n++) begin
      int channel;
      channel = LANE * Spacing + n % Spacing;
      tvalid <= 1'b1;
      tdata  <= {4'h0, 12'(n * 37), 4'h0, 12'(-n * 53)};
      tuser  <= 8'(channel);
      presented = -1;
      do begin
        @(posedge clk);
        if (presented < 0) presented = cycle;
      end while (!(tready && rst_n) && cycle - presented < longint'(stall_limit));
      if (!(tready && rst_n)) begin
        $display("ERROR: lane %0d: early sample %0d not accepted within %0d clocks", LANE, n,
                 stall_limit);
        errors++;
        break;
      end
      if (n == 0) early_first_accept = cycle;
      check_spacing(channel, presented, cycle, -1 - n);
    end
    tvalid <= 1'b0;
  endtask

  function automatic longint line_count();
    return longint'(line_valid.size());
  endfunction

  // Present every line in turn and hold each sample until it is accepted.
  task automatic play();
    int idle_clocks;
    longint presented_clock;
    lines_done = 0;
    for (int n = 0; n < line_valid.size(); n++) begin
      if (stop_request) break;

      // insert random gaps between slots
      forever begin
        if (gap_percent == 0) break;
        random_state = next_random(random_state);
        if (random_state % 100 >= gap_percent) break;
        tvalid <= 1'b0;
        @(posedge clk);
      end

      // pass an empty slot in one clock
      if (!line_valid[n]) begin
        tvalid <= 1'b0;
        @(posedge clk);
        accept_clock[n] = cycle;
        lines_done = n + 1;
        continue;
      end

      // hold the sample until tready
      tvalid <= 1'b1;
      tdata  <= {4'h0, line_q[n], 4'h0, line_i[n]};
      tuser  <= {2'b00, line_channel[n]};
      idle_clocks = 0;
      do begin
        @(posedge clk);
        idle_clocks++;
        if (idle_clocks == 1) presented_clock = cycle;
        if (idle_clocks == stall_limit) begin
          $display("ERROR: lane %0d: line %0d not accepted within %0d clocks", LANE, n,
                   stall_limit);
          errors++;
        end
      end while (!(tready && rst_n) && !stop_request);
      if (!(tready && rst_n)) break;
      accept_clock[n] = cycle;
      check_spacing(int'(line_channel[n]), presented_clock, cycle, n);
      samples++;
      lines_done = n + 1;
    end
    tvalid <= 1'b0;
  endtask

endmodule
