// Runner-BDM testbench helpers
package rb_tb_pkg;

  // record and message sizes
  localparam int RecordBytes = 64;
  localparam int MessageBits = 256;
  localparam int BeatBits = 128;
  localparam int BeatsPerRecord = 4;
  localparam real ClockMhz = 360.0;

  typedef bit [8*RecordBytes-1:0] record_t;
  typedef bit [MessageBits-1:0] message_t;

  // one line of expected.txt
  typedef struct {
    int channel;
    int burst_seq;
    int index;
    int count;
    int rate;
    int spare;
    message_t message;
    int crc_pass;
    longint last_line;
    int presence;
    int enable;
    int file_line;
  } expected_t;

  // one predicted field of fields.txt, or the reason it is not predicted
  typedef struct {
    bit     known;
    longint value;
    string  reason;
  } predicted_t;

  // one line of fields.txt
  typedef struct {
    int         channel;
    int         enable;
    int         burst_seq;
    int         index;
    predicted_t snr;
    longint     snr_low;
    longint     snr_high;
    predicted_t frequency;
    longint     frequency_tolerance;
    predicted_t lock;
    predicted_t alarm;
    predicted_t bit_errors;
    predicted_t uw_line;
    longint     time_low;
    longint     time_high;
    int         file_line;
  } model_fields_t;

  // presence of an expected burst; 1 (all or none) needs no name of its own
  localparam int PresenceRequired = 0;
  localparam int PresencePrefix = 2;

  // one record as read from the ring
  typedef struct {
    message_t message;
    longint unsigned station_time;
    int unsigned record_seq;
    int unsigned info;
    int channel;
    int rate;
    int index;
    int count;
    int spare;
    int crc_pass;
    int lock;
    int alarm;
    int burst_seq;
    int bit_errors;
    int snr;
    int frequency;
    int unsigned check_value;
    int unsigned last_word;
  } record_fields_t;

  // one write as the memory saw it: its number from 0 after reset, the first clock in which its
  // address or its first beat was valid, and its data
  typedef struct {
    int number;
    longint presented;
    record_t data;
  } presentation_t;

  // CRC settings as programmed over APB
  typedef struct {
    int degree;
    bit [31:0] poly;
    bit [31:0] init;
    bit [31:0] xorout;
    bit reflect;
  } crc_cfg_t;

  // Spaces, tabs and line ends, by code because not every simulator reads every escape.
  function automatic bit is_space(input byte c);
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  // Split a line into whitespace-separated words.
  function automatic void split_words(input string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte c;
      c = line.getc(i);
      if (is_space(c)) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  // Parse a signed decimal word; returns 0 on anything else.
  function automatic bit parse_dec(input string word, output longint value);
    longint result;
    int start;
    bit negative;
    value = 0;
    if (word.len() == 0) return 0;
    negative = (word.getc(0) == "-");
    start = negative ? 1 : 0;
    if (start >= word.len()) return 0;
    if (word.len() - start > 18) return 0;
    result = 0;
    for (int i = start; i < word.len(); i++) begin
      byte c;
      longint digit;
      c = word.getc(i);
      if (c < "0" || c > "9") return 0;
      digit  = longint'(c) - 64'd48;
      result = result * 10 + digit;
    end
    value = negative ? -result : result;
    return 1;
  endfunction

  // Parse a hex word of up to 256 bits, with an optional 0x prefix; returns its digit count,
  // or 0 for anything else.
  function automatic int parse_hex(input string word, output bit [255:0] value);
    int start;
    int digits;
    value  = '0;
    digits = 0;
    start  = 0;
    if (word.len() > 2 && word.getc(0) == "0" && (word.getc(1) == "x" || word.getc(1) == "X")) begin
      start = 2;
    end
    if (word.len() - start < 1 || word.len() - start > 64) return 0;
    for (int i = start; i < word.len(); i++) begin
      byte c;
      bit [3:0] nibble;
      c = word.getc(i);
      if (c >= "0" && c <= "9") nibble = 4'(int'(c) - 48);
      else if (c >= "a" && c <= "f") nibble = 4'(int'(c) - 87);
      else if (c >= "A" && c <= "F") nibble = 4'(int'(c) - 55);
      else return 0;
      value = {value[251:0], nibble};
      digits++;
    end
    return digits;
  endfunction

  // Parse a predicted value: a signed decimal, or ?reason where the model has none.
  function automatic bit parse_predicted(input string word, output predicted_t field);
    field.known  = 0;
    field.value  = 0;
    field.reason = "";
    if (word.len() > 1 && word.getc(0) == "?") begin
      field.reason = word.substr(1, word.len() - 1);
      return 1;
    end
    field.known = parse_dec(word, field.value);
    return field.known;
  endfunction

  // True for a line that holds only a comment or nothing.
  function automatic bit is_blank_or_comment(input string line);
    for (int i = 0; i < line.len(); i++) begin
      byte c;
      c = line.getc(i);
      if (c == "#") return 1;
      if (!is_space(c)) return 0;
    end
    return 1;
  endfunction

  // Message bit i of the spec is bit 255-i here.
  function automatic bit message_bit(input message_t message, input int i);
    return message[MessageBits-1-i];
  endfunction

  // Compute the check value V of a message as the interface specification defines it.
  function automatic bit [31:0] crc_check_value(input message_t message, input crc_cfg_t cfg);
    bit [31:0] mask;
    bit [31:0] state;
    bit [31:0] reflected;
    int covered;
    mask = (cfg.degree >= 32) ? 32'hFFFF_FFFF : ((32'd1 << cfg.degree) - 32'd1);
    covered = MessageBits - cfg.degree;
    state = cfg.init & mask;
    for (int group = 0; group < covered; group += 8) begin
      int width;
      width = (covered - group >= 8) ? 8 : covered - group;
      for (int k = 0; k < width; k++) begin
        int position;
        bit feedback;
        position = cfg.reflect ? group + width - 1 - k : group + k;
        feedback = message_bit(message, position) ^ state[cfg.degree-1];
        state = (state << 1) & mask;
        if (feedback) state = state ^ (cfg.poly & mask);
      end
    end
    if (cfg.reflect) begin
      reflected = '0;
      for (int i = 0; i < cfg.degree; i++) reflected[i] = state[cfg.degree-1-i];
      state = reflected;
    end
    return (state ^ cfg.xorout) & mask;
  endfunction

  // The last d message bits read as a number, first bit most significant.
  function automatic bit [31:0] crc_field(input message_t message, input int degree);
    bit [31:0] value;
    value = '0;
    for (int i = MessageBits - degree; i < MessageBits; i++) begin
      value = {value[30:0], message_bit(message, i)};
    end
    return value;
  endfunction

  // Byte k of a record.
  function automatic bit [7:0] record_byte(input record_t record, input int k);
    return record[8*k+:8];
  endfunction

  // Little-endian field of a record.
  function automatic longint unsigned record_field(input record_t record, input int first,
                                                   input int size);
    longint unsigned value;
    value = 0;
    for (int k = size - 1; k >= 0; k--) begin
      value = (value << 8) | longint'(record_byte(record, first + k));
    end
    return value;
  endfunction

  // Sign-extend a 16-bit field.
  function automatic int signed16(input longint unsigned value);
    return int'(16'(value)) - ((value & 64'h8000) != 0 ? 65536 : 0);
  endfunction

  // Take a record apart by the record layout.
  function automatic record_fields_t unpack_record(input record_t record);
    record_fields_t fields;
    for (int k = 0; k < 32; k++) fields.message[MessageBits-1-8*k-:8] = record_byte(record, k);
    fields.station_time = record_field(record, 32, 8);
    fields.record_seq = 32'(record_field(record, 40, 4));
    fields.info = 32'(record_field(record, 44, 4));
    fields.channel = int'(fields.info[5:0]);
    fields.rate = int'(fields.info[7:6]);
    fields.index = int'(fields.info[10:8]);
    fields.count = int'(fields.info[13:11]) + 1;
    fields.spare = int'(fields.info[14]);
    fields.crc_pass = int'(fields.info[15]);
    fields.lock = int'(fields.info[16]);
    fields.alarm = int'(fields.info[17]);
    fields.burst_seq = int'(record_field(record, 48, 2));
    fields.bit_errors = int'(record_field(record, 50, 2));
    fields.snr = signed16(record_field(record, 52, 2));
    fields.frequency = signed16(record_field(record, 54, 2));
    fields.check_value = 32'(record_field(record, 56, 4));
    fields.last_word = 32'(record_field(record, 60, 4));
    return fields;
  endfunction

  // Step a xorshift generator, so that every run is set by its seed alone.
  function automatic int unsigned next_random(input int unsigned state);
    int unsigned value;
    value = (state == 0) ? 32'h9E37_79B9 : state;
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  // Clocks to microseconds at the nominal clock.
  function automatic real clocks_to_us(input longint clocks);
    return real'(clocks) / ClockMhz;
  endfunction

endpackage
