// CRC engine testbench
module rb_par_crc_tb;

  localparam int MSG_BITS = 256;
  localparam int BEATS = 32;
  localparam int RANDOM_CASES = 400;
  localparam int WATCHDOG_CLOCKS = 200000;
  localparam string DEFAULT_VECTORS = "dv/tests/cases/crc_vectors.txt";

  typedef struct {
    int unsigned         degree;
    logic [31:0]         poly;
    logic [31:0]         init;
    logic [31:0]         xorout;
    logic                reflect;
    logic [MSG_BITS-1:0] message;
    logic [31:0]         value;
    logic                pass;
    string               origin;
  } crc_case_t;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic      [31:0] cfg_poly;
  logic      [ 5:0] cfg_degree;
  logic             cfg_reflect;
  logic      [31:0] cfg_init;
  logic      [31:0] cfg_xorout;
  logic             in_valid;
  logic             in_first;
  logic             in_last;
  logic      [ 7:0] in_byte;
  logic             crc_valid;
  logic      [31:0] crc_value;
  logic             crc_ok;

  crc_case_t        cases          [$];
  crc_case_t        expected       [$];
  int               seed = 1;
  int               checked = 0;
  int               failures = 0;
  int               file_cases = 0;
  longint           clocks = 0;

  always #5 clk = ~clk;

  rb_par_crc u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_poly_i   (cfg_poly),
      .cfg_degree_i (cfg_degree),
      .cfg_reflect_i(cfg_reflect),
      .cfg_init_i   (cfg_init),
      .cfg_xorout_i (cfg_xorout),
      .in_valid_i   (in_valid),
      .in_first_i   (in_first),
      .in_last_i    (in_last),
      .in_byte_i    (in_byte),
      .crc_valid_o  (crc_valid),
      .crc_value_o  (crc_value),
      .crc_ok_o     (crc_ok)
  );

  // Bit-serial CRC written from the specification, independent of the engine.
  function automatic logic [31:0] reference_value(crc_case_t c);
    logic [31:0] mask;
    logic [31:0] register;
    logic [31:0] reflected;
    logic        feedback;
    int          covered;
    int          group_start;
    int          group_len;
    int          bit_index;

    mask     = (c.degree == 32) ? 32'hFFFF_FFFF : (32'd1 << c.degree) - 1;
    register = c.init & mask;
    covered  = MSG_BITS - c.degree;
    for (group_start = 0; group_start < covered; group_start += 8) begin
      group_len = (covered - group_start < 8) ? covered - group_start : 8;
      for (int j = 0; j < group_len; j++) begin
        bit_index = c.reflect ? group_start + group_len - 1 - j : group_start + j;
        feedback  = c.message[MSG_BITS-1-bit_index] ^ register[c.degree-1];
        register  = (register << 1) & mask;
        if (feedback) register = register ^ (c.poly & mask);
      end
    end
    if (c.reflect) begin
      reflected = '0;
      for (int i = 0; i < c.degree; i++) reflected[i] = register[c.degree-1-i];
      register = reflected;
    end
    return (register ^ c.xorout) & mask;
  endfunction

  function automatic logic reference_pass(crc_case_t c);
    logic [31:0] mask;
    mask = (c.degree == 32) ? 32'hFFFF_FFFF : (32'd1 << c.degree) - 1;
    return (c.message[31:0] & mask) == reference_value(c);
  endfunction

  // Read the model's vectors. Any line that does not parse ends the run.
  task automatic read_vectors(input string path);
    int        fd;
    int        fields;
    int        line_no;
    string     line;
    crc_case_t c;
    int        degree;
    int        reflect;
    int        pass;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open CRC vectors %s", path);
    line_no = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      if (line.len() == 0 || line.substr(0, 0) == "#" || line.substr(0, 0) == "\n") continue;
      fields = $sscanf(
          line,
          "%d %h %h %h %d %h %h %d",
          degree,
          c.poly,
          c.init,
          c.xorout,
          reflect,
          c.message,
          c.value,
          pass
      );
      if (fields != 8) $fatal(1, "%s:%0d: cannot parse vector line", path, line_no);
      if (degree < 8 || degree > 32)
        $fatal(1, "%s:%0d: degree %0d outside 8..32", path, line_no, degree);
      c.degree  = degree;
      c.reflect = reflect[0];
      c.pass    = pass[0];
      c.origin  = $sformatf("%s:%0d", path, line_no);
      cases.push_back(c);
    end
    $fclose(fd);
    if (cases.size() == 0) $fatal(1, "no CRC vectors in %s", path);
    file_cases = cases.size();
    $display("read %0d CRC vectors from %s", file_cases, path);
  endtask

  // Add random settings and messages checked against the bit-serial reference.
  task automatic add_random_cases(input int count);
    crc_case_t c;
    logic [31:0] mask;
    for (int n = 0; n < count; n++) begin
      c.degree = 8 + $urandom_range(0, 24);
      mask     = (c.degree == 32) ? 32'hFFFF_FFFF : (32'd1 << c.degree) - 1;
      c.poly   = $urandom() & mask;
      if ($urandom_range(0, 3) == 0) c.poly = c.poly | (32'd1 << (c.degree - 1));
      c.init    = $urandom();
      c.xorout  = $urandom();
      c.reflect = $urandom_range(0, 1);
      for (int w = 0; w < MSG_BITS / 32; w++) c.message[w*32+:32] = $urandom();
      if ($urandom_range(0, 1) == 1) begin
        c.message = c.message & ~{{(MSG_BITS - 32) {1'b0}}, mask};
        c.message = c.message | {{(MSG_BITS - 32) {1'b0}}, reference_value(c)};
      end
      c.value  = reference_value(c);
      c.pass   = reference_pass(c);
      c.origin = $sformatf("random case %0d", n);
      cases.push_back(c);
    end
    $display("added %0d random cases", count);
  endtask

  // Drive the settings in the first beat's clock only, so a late sample is caught.
  task automatic scramble_settings();
    cfg_poly    = $urandom();
    cfg_degree  = $urandom();
    cfg_reflect = $urandom();
    cfg_init    = $urandom();
    cfg_xorout  = $urandom();
  endtask

  task automatic send_case(input crc_case_t c);
    for (int beat = 0; beat < BEATS; beat++) begin
      // insert idle clocks on some beats
      if ($urandom_range(0, 7) == 0) begin
        in_valid = 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        #1;
      end
      in_valid = 1'b1;
      in_first = (beat == 0);
      in_last  = (beat == BEATS - 1);
      in_byte  = c.message[MSG_BITS-1-8*beat-:8];
      if (beat == 0) begin
        cfg_poly    = c.poly;
        cfg_degree  = c.degree[5:0];
        cfg_reflect = c.reflect;
        cfg_init    = c.init;
        cfg_xorout  = c.xorout;
        expected.push_back(c);
      end
      @(posedge clk);
      #1;
      if (beat == 0) scramble_settings();
    end
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last  = 1'b0;
  endtask

  // check results in order
  always @(posedge clk) begin
    if (rst_n && crc_valid) begin
      crc_case_t c;
      logic [31:0] mask;
      if (expected.size() == 0) begin
        $error("result with no message outstanding");
        failures++;
      end else begin
        c = expected.pop_front();
        mask = (c.degree == 32) ? 32'hFFFF_FFFF : (32'd1 << c.degree) - 1;
        if (crc_value !== (c.value & mask) || crc_value !== c.value || crc_ok !== c.pass) begin
          $error(
              "%s: d=%0d poly=%08h init=%08h xorout=%08h reflect=%0d: got V=%08h pass=%0b, expected V=%08h pass=%0b",
              c.origin, c.degree, c.poly, c.init, c.xorout, c.reflect, crc_value, crc_ok, c.value,
              c.pass);
          failures++;
        end
        checked++;
        if (checked % 100 == 0) $display("checked %0d of %0d messages", checked, cases.size());
      end
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    clocks++;
    if (clocks > WATCHDOG_CLOCKS) $fatal(1, "watchdog: no finish after %0d clocks", clocks);
  end

  initial begin
    string vectors;
    int    reference_errors;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = DEFAULT_VECTORS;
    void'($urandom(seed));
    $display("rb_par_crc_tb: seed %0d", seed);

    in_valid = 1'b0;
    in_first = 1'b0;
    in_last  = 1'b0;
    in_byte  = '0;
    scramble_settings();

    read_vectors(vectors);

    // the bit-serial reference must agree with the model before it checks anything
    reference_errors = 0;
    foreach (cases[i]) begin
      if (reference_value(
              cases[i]
          ) !== cases[i].value || reference_pass(
              cases[i]
          ) !== cases[i].pass)
        reference_errors++;
    end
    if (reference_errors != 0)
      $fatal(1, "bit-serial reference disagrees with %0d model vectors", reference_errors);
    $display("bit-serial reference agrees with all %0d model vectors", file_cases);

    add_random_cases(RANDOM_CASES);

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    // back-to-back messages with changing settings
    foreach (cases[i]) begin
      send_case(cases[i]);
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 4)) @(posedge clk);
        #1;
      end
    end

    // drain
    repeat (20) @(posedge clk);
    if (expected.size() != 0) $error("%0d messages gave no result", expected.size());
    if (checked != cases.size()) $error("checked %0d of %0d messages", checked, cases.size());
    if (failures != 0 || expected.size() != 0 || checked != cases.size()) begin
      $fatal(1, "FAIL rb_par_crc: %0d mismatches", failures);
    end
    $display("checked %0d messages (%0d model vectors, %0d random)", checked, file_cases,
             cases.size() - file_cases);
    $display("PASS rb_par_crc");
    $finish;
  end

endmodule
