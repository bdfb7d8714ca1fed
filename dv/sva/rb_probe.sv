// Loop state probe
module rb_probe_tim (
    input logic        clk,
    input logic        af_valid,
    input logic [ 4:0] af_ch,
    input logic        nc_valid,
    input logic [ 4:0] nc_ch,
    input logic        nc_phase,
    input logic [15:0] nc_sym,
    input logic [15:0] nc_mu
);

  int     fd = 0;
  longint samples[32];
  string  folder;

  // Open one file for each lane when the run asks for a probe.
  initial begin
    foreach (samples[c]) samples[c] = 0;
    if ($value$plusargs("probe=%s", folder)) begin
      fd = $fopen($sformatf("%s/tim_%m.txt", folder), "w");
      if (fd == 0) $display("ERROR: probe: cannot write into %s", folder);
    end
  end

  // Count each channel's input samples.
  always @(posedge clk) begin
    if (af_valid) samples[af_ch] <= samples[af_ch] + 1;
  end

  // Write every interpolant: channel, phase, symbol, samples in so far and mu.
  always @(posedge clk) begin
    if (fd != 0 && nc_valid) begin
      $fdisplay(fd, "%0d %0d %0d %0d %0d", nc_ch, nc_phase, nc_sym, samples[nc_ch], nc_mu);
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule

module rb_probe_car (
    input logic        clk,
    input logic        run,
    input logic [ 4:0] ch,
    input logic [12:0] pos,
    input logic [31:0] theta,
    input logic [12:0] i_rot,
    input logic [12:0] q_rot
);

  int    fd = 0;
  string folder;

  initial begin
    if ($value$plusargs("probe=%s", folder)) begin
      fd = $fopen($sformatf("%s/car_%m.txt", folder), "w");
      if (fd == 0) $display("ERROR: probe: cannot write into %s", folder);
    end
  end

  // Write every derotated symbol: channel, position, loop phase and I', Q'.
  always @(posedge clk) begin
    if (fd != 0 && run) begin
      $fdisplay(fd, "%0d %0d %0d %0d %0d", ch, pos, theta, $signed(i_rot), $signed(q_rot));
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule

bind rb_tim rb_probe_tim u_probe (
    .clk     (clk),
    .af_valid(af_valid),
    .af_ch   (af_ch),
    .nc_valid(nc_valid),
    .nc_ch   (nc_ch),
    .nc_phase(nc_phase),
    .nc_sym  (nc_sym),
    .nc_mu   (nc_mu)
);

bind rb_car rb_probe_car u_probe (
    .clk  (clk),
    .run  (run_c6),
    .ch   (ch_c6),
    .pos  (pos_pipe[6]),
    .theta(theta_pipe[6]),
    .i_rot(i_rot_c6),
    .q_rot(q_rot_c6)
);
