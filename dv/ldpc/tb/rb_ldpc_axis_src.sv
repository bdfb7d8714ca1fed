// LDPC AXI4-Stream packet source
module rb_ldpc_axis_src
  import rb_ldpc_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         tvalid,
    input  logic         tready,
    output logic [127:0] tdata,
    output logic         tlast
);

  // in.txt, one entry per beat
  bit                  beat_last                    [$];
  bit          [127:0] beat_data                    [$];

  int unsigned         random_state = 1;
  int                  idle_percent = 0;
  int                  errors = 0;
  int                  beats_sent = 0;
  int                  packets_sent = 0;
  bit                  playing = 0;
  bit                  stop_request = 0;
  longint              clock = 0;

  // With +schedule_ps, header p is not offered before p times that period from the start of play.
  longint              schedule_ps = 0;
  longint              play_start = 0;

  // Header beat header_limit and later are not offered; the testbench raises the limit.
  int                  header_limit = 32'h7FFF_FFFF;

  initial begin
    void'($value$plusargs("schedule_ps=%d", schedule_ps));
    tvalid = 1'b0;
    tdata  = '0;
    tlast  = 1'b0;
  end

  always @(posedge clk) clock <= clock + 1;

  function automatic void fail(input string text);
    $display("ERROR: source: %s", text);
    errors++;
  endfunction

  // Read in.txt; any line that is not a beat is an error.
  task automatic load(input string path, output bit ok);
    bit [127:0] unused[$];
    string problem;
    ok = read_beat_file(path, 1'b0, beat_last, beat_data, unused, problem);
    if (!ok) fail(problem);
    $display("source: %0d beats from %s", beat_data.size(), path);
  endtask

  // Offer every beat in turn and hold it until taken, until stop_request. Within a packet a beat
  // may wait one clock at most. The first beat is offered at once.
  task automatic play();
    bit header;
    header = 1;
    playing = 1;
    beats_sent = 0;
    packets_sent = 0;
    while (rst_n !== 1'b1) @(posedge clk);
    play_start = clock;
    if (schedule_ps > 0) begin
      $display("source: schedule from clock %0d, a header every %0d ps", play_start, schedule_ps);
    end
    for (int n = 0; n < beat_data.size() && !stop_request; n++) begin
      int stalls;
      random_state = rb_tb_pkg::next_random(random_state);
      if (n > 0 && int'(random_state % 100) < idle_percent) begin
        tvalid <= 1'b0;
        @(posedge clk);
      end
      while (header && (clock - play_start) * 2 * HalfPeriodPs < packets_sent * schedule_ps) begin
        tvalid <= 1'b0;
        @(posedge clk);
      end
      while (header && packets_sent >= header_limit && !stop_request) begin
        tvalid <= 1'b0;
        @(posedge clk);
      end
      if (stop_request) break;
      tvalid <= 1'b1;
      tdata  <= beat_data[n];
      tlast  <= beat_last[n];
      stalls = -1;
      do begin
        @(posedge clk);
        stalls++;
      end while (tready !== 1'b1 && !stop_request);
      if (tready !== 1'b1) break;
      if (!header && stalls > 1) begin
        fail($sformatf("beat %0d inside a packet waited %0d clocks for tready", n, stalls));
      end
      beats_sent++;
      header = beat_last[n];
      if (beat_last[n]) packets_sent++;
    end
    tvalid <= 1'b0;
    tlast  <= 1'b0;
    playing = 0;
    $display("source: %0d beats, %0d packets sent at clock %0d", beats_sent, packets_sent, clock);
  endtask

endmodule
