// LDPC AXI4-Stream checking sink
module rb_ldpc_axis_sink
  import rb_ldpc_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         tvalid,
    output logic         tready,
    input  logic         force_ready,
    input  logic [127:0] tdata,
    input  logic         tlast
);

  // out.txt, one entry per beat
  bit                  expected_last       [$];
  bit          [127:0] expected_data       [$];
  bit          [127:0] expected_mask       [$];

  int unsigned         random_state = 1;
  int                  busy_percent = 0;
  longint              hold_from = -1;
  longint              hold_clocks = 0;
  bit                  enabled = 0;
  int                  errors = 0;
  int                  beats_checked = 0;
  int                  packets_checked = 0;
  int                  packet_beat = 0;
  longint              clock = 0;

  // the beat offered in the previous clock and not taken
  bit                  offered = 0;
  bit          [127:0] offered_data;
  bit                  offered_last;

  initial tready = 1'b0;

  function automatic void fail(input string text);
    $display("ERROR: sink: clock %0d: %s", clock, text);
    errors++;
  endfunction

  // Start again from the first expected beat, after a reset in traffic.
  function automatic void restart();
    $display("sink: restart after %0d packets and %0d beats", packets_checked, beats_checked);
    beats_checked = 0;
    packets_checked = 0;
    packet_beat = 0;
  endfunction

  function automatic bit done();
    return beats_checked == expected_data.size();
  endfunction

  // Read out.txt; any line that is not a beat is an error.
  task automatic load(input string path, output bit ok);
    string problem;
    ok = read_beat_file(path, 1'b1, expected_last, expected_data, expected_mask, problem);
    if (!ok) fail(problem);
    $display("sink: %0d beats expected from %s", expected_data.size(), path);
  endtask

  // Check each beat taken, and that an offered beat stays until taken.
  always @(posedge clk) begin
    clock <= clock + 1;
    if (!rst_n) begin
      offered = 0;
    end else begin
      if (offered && (tvalid !== 1'b1 || tdata !== offered_data || tlast !== offered_last)) begin
        fail("beat withdrawn or changed before it was taken");
      end
      if (tvalid === 1'b1 && (tready || force_ready === 1'b1)) begin
        int n;
        n = beats_checked;
        if (n >= expected_data.size()) begin
          fail($sformatf(
               "beat %0d past the %0d expected: 0x%032h last %b",
               n,
               expected_data.size(),
               tdata,
               tlast
               ));
        end else if ((tdata & expected_mask[n]) !== expected_data[n] ||
                     tlast !== expected_last[n]) begin
          fail($sformatf(
               "packet %0d beat %0d: 0x%032h last %b, expected 0x%032h last %b under 0x%032h",
               packets_checked,
               packet_beat,
               tdata,
               tlast,
               expected_data[n],
               expected_last[n],
               expected_mask[n]
               ));
        end
        beats_checked++;
        packet_beat++;
        if (tlast === 1'b1) begin
          packet_beat = 0;
          packets_checked++;
          $display("sink: packet %0d checked at clock %0d, status 0x%032h", packets_checked - 1,
                   clock, expected_data[n]);
        end
      end
      offered = tvalid === 1'b1 && !tready && force_ready !== 1'b1;
      offered_data = tdata;
      offered_last = tlast;
    end

    // backpressure: held for hold_clocks from hold_from, random after that
    random_state = rb_tb_pkg::next_random(random_state);
    if (!enabled || (hold_from >= 0 && clock >= hold_from && clock < hold_from + hold_clocks)) begin
      tready <= 1'b0;
    end else begin
      tready <= int'(random_state % 100) >= busy_percent;
    end
  end

endmodule
