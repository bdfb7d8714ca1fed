// LDPC testbench helpers
package rb_ldpc_tb_pkg;

  localparam int HalfPeriodPs = 1389;
  localparam int ResetClocks = 20;
  localparam int WideBits = 512;

  typedef bit [WideBits-1:0] wide_t;

  // a line of a case file that is neither blank nor a comment
  typedef struct {
    int    number;
    string text;
  } case_line_t;

  // Read the lines of a case file that carry something; false when it cannot be opened.
  function automatic bit read_case_file(input string path, ref case_line_t lines[$]);
    int fd;
    int number;
    string text;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      return 0;
    end
    number = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      number++;
      if (!rb_tb_pkg::is_blank_or_comment(text)) lines.push_back('{number, text});
    end
    $fclose(fd);
    return 1;
  endfunction

  // Parse a hex word of exactly the given digit count, at most 128; returns 0 on anything else.
  function automatic bit parse_hex_digits(input string word, input int digits, output wide_t value);
    value = '0;
    if (digits < 1 || digits > WideBits / 4 || word.len() != digits) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte c;
      bit [3:0] nibble;
      c = word.getc(i);
      if (c >= "0" && c <= "9") nibble = 4'(int'(c) - 48);
      else if (c >= "a" && c <= "f") nibble = 4'(int'(c) - 87);
      else if (c >= "A" && c <= "F") nibble = 4'(int'(c) - 55);
      else return 0;
      value = {value[WideBits-5:0], nibble};
    end
    return 1;
  endfunction

  // Parse a beat of 32 digits or a word of 8.
  function automatic bit parse_beat(input string word, output bit [127:0] value);
    wide_t wide;
    bit ok;
    ok = parse_hex_digits(word, 32, wide);
    value = wide[127:0];
    return ok && wide[WideBits-1:128] == 0;
  endfunction

  function automatic bit parse_word(input string word, output bit [31:0] value);
    wide_t wide;
    bit ok;
    ok = parse_hex_digits(word, 8, wide);
    value = wide[31:0];
    return ok && wide[WideBits-1:32] == 0;
  endfunction

  // Parse a stream line: tlast, data and, with_mask set, the mask.
  function automatic bit parse_beat_line(input string words[$], input bit with_mask,
                                         output bit last, output bit [127:0] data,
                                         output bit [127:0] mask);
    longint value;
    last = 0;
    data = '0;
    mask = '1;
    if (words.size() != (with_mask ? 3 : 2) || !parse_range(words[0], 0, 1, value)) return 0;
    last = value != 0;
    if (!parse_beat(words[1], data)) return 0;
    return !with_mask || parse_beat(words[2], mask);
  endfunction

  // Read a stream file (in.txt, or out.txt with masks) into its queues. False with the reason in
  // problem when the file cannot be read, a line is not a beat, or it holds no beat.
  function automatic bit read_beat_file(input string path, input bit with_mask, ref bit last[$],
                                        ref bit [127:0] data[$], ref bit [127:0] mask[$],
                                        output string problem);
    case_line_t lines[$];
    string words[$];
    problem = "";
    last.delete();
    data.delete();
    mask.delete();
    if (!read_case_file(path, lines)) begin
      problem = $sformatf("cannot open %s", path);
      return 0;
    end
    foreach (lines[n]) begin
      bit line_last;
      bit [127:0] line_data;
      bit [127:0] line_mask;
      rb_tb_pkg::split_words(lines[n].text, words);
      if (!parse_beat_line(words, with_mask, line_last, line_data, line_mask)) begin
        problem =
            $sformatf("%s line %0d cannot be parsed: %s", path, lines[n].number, lines[n].text);
        return 0;
      end
      last.push_back(line_last);
      data.push_back(line_data);
      mask.push_back(line_mask);
    end
    if (data.size() == 0) begin
      problem = $sformatf("%s holds no beat", path);
      return 0;
    end
    return 1;
  endfunction

  // Parse a decimal word within [low, high].
  function automatic bit parse_range(input string word, input longint low, input longint high,
                                     output longint value);
    return rb_tb_pkg::parse_dec(word, value) && value >= low && value <= high;
  endfunction

endpackage
