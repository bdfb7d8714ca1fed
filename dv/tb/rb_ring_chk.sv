// Ring record checker
module rb_ring_chk
  import rb_tb_pkg::*;
();

  localparam int Channels = 64;
  localparam int LaneChannels = 32;

  // expected records, in file order and per channel
  expected_t       expected_all             [       $];
  expected_t       pending                  [Channels] [$];
  bit              found                    [       $];
  model_fields_t   model_fields             [       $];

  // model field comparisons: records compared and not predicted, by field and reason
  int              field_compared           [string];
  int              field_unknown            [string];
  longint          latch_low;
  longint          latch_high;

  // settings
  bit              exact = 1;
  real             latency_limit_us = 100.0;
  crc_cfg_t        crc;
  bit              stop_allowed = 0;
  longint unsigned time_base = 0;
  longint          lanes_start = 0;

  // open burst of each channel
  bit              open                     [Channels];
  int              open_seq                 [Channels];
  int              open_count               [Channels];
  int              open_next                [Channels];
  int              open_rate                [Channels];
  int              open_spare               [Channels];
  longint unsigned open_time                [Channels];
  bit              seen                     [Channels];
  int              open_presence            [Channels];

  // enable number of each channel, and a burst that a ring restart ended
  int              channel_enable           [Channels];
  bit              closed                   [Channels];
  int              closed_seq               [Channels];

  // records of one channel written to a file, for comparison between runs
  int              dump_channel = -1;
  int              dump_fd = 0;

  int              errors = 0;
  int              records = 0;
  int              matched = 0;
  int              last_match = -1;
  int              unmatched = 0;
  int unsigned     next_record_seq = 0;
  longint          worst_latency = -1;
  int              worst_channel = -1;
  int              worst_burst = -1;
  int              over_limit = 0;
  longint          first_response = -1;
  longint          last_response = -1;

  // failed checks by kind, for the summary at the end
  int              failures_by_kind         [string];

  // Report a failed check and count it under its kind.
  function automatic void fail_kind(input string kind, input string text);
    $display("ERROR: ring: %s", text);
    errors++;
    if (!failures_by_kind.exists(kind)) failures_by_kind[kind] = 0;
    failures_by_kind[kind]++;
  endfunction

  function automatic void fail(input string text);
    fail_kind("other", text);
  endfunction

  // Report one field that differs from its expected value.
  function automatic void fail_field(input int channel, input int burst, input int index,
                                     input string field, input string expected,
                                     input string observed);
    fail_kind(field, $sformatf(
              "channel %0d burst %0d index %0d: %s expected %s, seen %s",
              channel,
              burst,
              index,
              field,
              expected,
              observed
              ));
  endfunction

  // Read expected.txt; an unparsable line or an empty list is an error.
  task automatic load(input string path, output bit ok);
    int fd;
    int number;
    string line;
    string words[$];
    ok = 1;
    expected_all.delete();
    foreach (pending[c]) pending[c].delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      ok = 0;
      return;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      expected_t entry;
      longint value[11];
      bit [255:0] message;
      bit parsed;
      number++;
      if (is_blank_or_comment(line)) continue;
      split_words(line, words);
      parsed = (words.size() == 9 || words.size() == 11);
      value[9] = 0;
      value[10] = 0;
      if (parsed) begin
        for (int k = 0; k < words.size(); k++) begin
          if (k == 6) parsed &= parse_hex(words[k], message) == 64;
          else parsed &= parse_dec(words[k], value[k]);
        end
      end
      if (parsed) begin
        parsed = value[0] >= 0 && value[0] < longint'(Channels) && value[1] >= 0 && value[1] < 65536
            && value[3] >= 1 && value[3] <= 8 && value[2] >= 0 && value[2] < value[3]
            && value[4] >= 0 && value[4] <= 2 && value[5] >= 0 && value[5] <= 1
            && value[7] >= 0 && value[7] <= 1 && value[8] >= 0 && value[9] >= 0 && value[9] <= 2
            && value[10] >= 0;
      end
      if (!parsed) begin
        fail($sformatf("%s line %0d cannot be parsed: %s", path, number, line));
        ok = 0;
        break;
      end
      entry.channel = int'(value[0]);
      entry.burst_seq = int'(value[1]);
      entry.index = int'(value[2]);
      entry.count = int'(value[3]);
      entry.rate = int'(value[4]);
      entry.spare = int'(value[5]);
      entry.message = message;
      entry.crc_pass = int'(value[7]);
      entry.last_line = value[8];
      entry.presence = int'(value[9]);
      entry.enable = int'(value[10]);
      entry.file_line = number;
      expected_all.push_back(entry);
      found.push_back(1'b0);
      pending[entry.channel].push_back(entry);
    end
    $fclose(fd);
    if (ok && expected_all.size() == 0) begin
      fail($sformatf("%s lists no records", path));
      ok = 0;
    end
    $display("ring: %0d expected records from %s", expected_all.size(), path);
    if (ok) load_fields(path, ok);
  endtask

  // Read fields.txt beside expected.txt: the model's fields of every expected record, in order.
  task automatic load_fields(input string expected_path, output bit ok);
    int fd;
    int number;
    string path;
    string line;
    string words[$];
    ok = 1;
    model_fields.delete();
    if (expected_path.len() < 12 || expected_path.substr(
            expected_path.len() - 12, expected_path.len() - 1
        ) != "expected.txt") begin
      fail($sformatf("%s is not named expected.txt, so fields.txt cannot be found", expected_path));
      ok = 0;
      return;
    end
    path = {expected_path.substr(0, expected_path.len() - 13), "fields.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      ok = 0;
      return;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      model_fields_t entry;
      longint value[4];
      bit parsed;
      number++;
      if (is_blank_or_comment(line)) continue;
      split_words(line, words);
      parsed = words.size() == 15;
      if (parsed) begin
        for (int k = 0; k < 4; k++) parsed &= parse_dec(words[k], value[k]);
        parsed &= parse_predicted(words[4], entry.snr) || entry.snr.reason.len() > 0;
        parsed &= parse_dec(words[5], entry.snr_low);
        parsed &= parse_dec(words[6], entry.snr_high);
        parsed &= parse_predicted(words[7], entry.frequency) || entry.frequency.reason.len() > 0;
        parsed &= parse_dec(words[8], entry.frequency_tolerance);
        parsed &= parse_predicted(words[9], entry.lock) || entry.lock.reason.len() > 0;
        parsed &= parse_predicted(words[10], entry.alarm) || entry.alarm.reason.len() > 0;
        parsed &= parse_predicted(words[11], entry.bit_errors) || entry.bit_errors.reason.len() > 0;
        parsed &= parse_predicted(words[12], entry.uw_line) || entry.uw_line.reason.len() > 0;
        parsed &= parse_dec(words[13], entry.time_low);
        parsed &= parse_dec(words[14], entry.time_high);
      end
      if (parsed) begin
        int n;
        n = model_fields.size();
        parsed = n < expected_all.size() && value[0] == longint'(expected_all[n].channel)
            && value[1] == longint'(expected_all[n].enable)
            && value[2] == longint'(expected_all[n].burst_seq)
            && value[3] == longint'(expected_all[n].index) && entry.snr_low <= entry.snr_high
            && entry.frequency_tolerance >= 0 && entry.time_low <= entry.time_high;
      end
      if (!parsed) begin
        fail($sformatf(
             "%s line %0d cannot be parsed or does not follow expected.txt: %s", path, number, line
             ));
        ok = 0;
        break;
      end
      entry.channel = int'(value[0]);
      entry.enable = int'(value[1]);
      entry.burst_seq = int'(value[2]);
      entry.index = int'(value[3]);
      entry.file_line = number;
      model_fields.push_back(entry);
    end
    $fclose(fd);
    if (ok && model_fields.size() != expected_all.size()) begin
      fail($sformatf(
           "%s lists %0d records, expected.txt %0d", path, model_fields.size(), expected_all.size()
           ));
      ok = 0;
    end
  endtask

  // Forget every record seen, for a new pass after a reset.
  task automatic restart();
    foreach (pending[c]) pending[c].delete();
    foreach (expected_all[n]) begin
      pending[expected_all[n].channel].push_back(expected_all[n]);
      found[n] = 0;
    end
    foreach (open[c]) begin
      open[c] = 0;
      seen[c] = 0;
      closed[c] = 0;
      channel_enable[c] = 0;
    end
    next_record_seq = 0;
    records = 0;
    matched = 0;
    last_match = -1;
    unmatched = 0;
    worst_latency = -1;
    $display("ring: checker restarted");
  endtask

  // Check every expected record's last_line against the lane files.
  task automatic check_lines(output bit ok);
    ok = 1;
    foreach (expected_all[n]) begin
      int lane;
      lane = expected_all[n].channel / LaneChannels;
      if (!rb_tb.line_has_channel(lane, expected_all[n].last_line, expected_all[n].channel)) begin
        fail($sformatf(
             "expected.txt line %0d: line %0d of lane %0d is not a sample of channel %0d",
             expected_all[n].file_line,
             expected_all[n].last_line,
             lane,
             expected_all[n].channel
             ));
        ok = 0;
      end
      if (model_fields[n].uw_line.known && !rb_tb.line_has_channel(
              lane, model_fields[n].uw_line.value, expected_all[n].channel
          )) begin
        fail($sformatf(
             "fields.txt line %0d: UW line %0d of lane %0d is not a sample of channel %0d",
             model_fields[n].file_line,
             model_fields[n].uw_line.value,
             lane,
             expected_all[n].channel
             ));
        ok = 0;
      end
    end
  endtask

  // Compare one field with the model's value within a tolerance, or count it as not predicted.
  function automatic void compare_field(input string name, input longint got,
                                        input predicted_t want, input longint tolerance,
                                        input record_fields_t record);
    compare_range(name, got, want, want.value - tolerance, want.value + tolerance, record);
  endfunction

  // Compare one field with the model's range, or count it as not predicted.
  function automatic void compare_range(input string name, input longint got,
                                        input predicted_t want, input longint low,
                                        input longint high, input record_fields_t record);
    if (!want.known) begin
      string key;
      key = {name, " (", want.reason, ")"};
      if (!field_unknown.exists(key)) field_unknown[key] = 0;
      field_unknown[key]++;
      return;
    end
    if (!field_compared.exists(name)) field_compared[name] = 0;
    field_compared[name]++;
    if (got < low || got > high) begin
      fail_field(record.channel, record.burst_seq, record.index, name,
                 low == high ? $sformatf("%0d", want.value)
                 : $sformatf("%0d (%0d to %0d)", want.value, low, high), $sformatf("%0d", got));
    end
  endfunction

  // Show a predicted value, or its reason.
  function automatic string show(input predicted_t field);
    return field.known ? $sformatf("%0d", field.value) : {"?", field.reason};
  endfunction

  // Compare the fields that the model predicts: SNR, frequency, lock, alarm, bit errors and the
  // station time against the clock at which the UW's last symbol was accepted.
  function automatic void check_model_fields(input record_fields_t got, input int n);
    model_fields_t want;
    longint accepted;
    longint delay;
    want = model_fields[n];
    compare_range("snr", longint'(got.snr), want.snr, want.snr_low, want.snr_high, got);
    compare_field("frequency", longint'(got.frequency), want.frequency, want.frequency_tolerance,
                  got);
    compare_field("lock", longint'(got.lock), want.lock, 0, got);
    compare_field("alarm", longint'(got.alarm), want.alarm, 0, got);
    compare_field("bit_errors", longint'(got.bit_errors), want.bit_errors, 0, got);
    if (!want.uw_line.known) begin
      compare_field("station_time", 0, want.uw_line, 0, got);
      return;
    end
    accepted = rb_tb.line_accept(got.channel / LaneChannels, want.uw_line.value);
    if (accepted < 0) begin
      fail_kind("station_time", $sformatf(
           "channel %0d burst %0d: UW line %0d was never accepted",
           got.channel,
           got.burst_seq,
           want.uw_line.value
           ));
      return;
    end

    // Place the latch clock against the clock of the UW's last sample.
    delay = longint'(got.station_time - time_base) - accepted;
    if (got.index == 0) begin
      $display(
          "ring: fields channel %0d burst %0d snr %0d model %s frequency %0d model %s lock %0d model %s station time %0d",
          got.channel, want.burst_seq, got.snr, show(want.snr), got.frequency, show(want.frequency
          ), got.lock, show(want.lock), delay);
    end
    if (!field_compared.exists("station_time")) field_compared["station_time"] = 0;
    field_compared["station_time"]++;
    if (field_compared["station_time"] == 1 || delay < latch_low) latch_low = delay;
    if (field_compared["station_time"] == 1 || delay > latch_high) latch_high = delay;
    if (delay < want.time_low || delay > want.time_high) begin
      fail_field(got.channel, got.burst_seq, got.index, "station_time",
                 $sformatf("%0d to %0d clocks after the UW's last sample", want.time_low,
                           want.time_high), $sformatf("%0d", delay));
    end
  endfunction

  // Print how many records each model field was compared on, and what was not predicted.
  function automatic void report_fields();
    foreach (field_compared[name]) begin
      $display("ring: %s compared with the model on %0d records", name, field_compared[name]);
    end
    foreach (field_unknown[key]) begin
      $display("ring: %s not predicted by the model on %0d records", key, field_unknown[key]);
    end
    if (field_compared.exists("station_time")) begin
      $display("ring: station time %0d to %0d clocks after the UW's last sample", latch_low,
               latch_high);
    end
  endfunction

  // Compare a record with the expected one, field by field; with report set, every differing
  // field is an error of its own.
  function automatic bit same(input record_fields_t got, input expected_t want, input bit report);
    string field[$];
    string expected[$];
    string observed[$];
    if (got.burst_seq != want.burst_seq) begin
      field.push_back("burst_seq");
      expected.push_back($sformatf("%0d", want.burst_seq));
      observed.push_back($sformatf("%0d", got.burst_seq));
    end
    if (got.index != want.index) begin
      field.push_back("index");
      expected.push_back($sformatf("%0d", want.index));
      observed.push_back($sformatf("%0d", got.index));
    end
    if (got.count != want.count) begin
      field.push_back("count");
      expected.push_back($sformatf("%0d", want.count));
      observed.push_back($sformatf("%0d", got.count));
    end
    if (got.rate != want.rate) begin
      field.push_back("rate");
      expected.push_back($sformatf("%0d", want.rate));
      observed.push_back($sformatf("%0d", got.rate));
    end
    if (got.spare != want.spare) begin
      field.push_back("spare");
      expected.push_back($sformatf("%0d", want.spare));
      observed.push_back($sformatf("%0d", got.spare));
    end
    if (got.crc_pass != want.crc_pass) begin
      field.push_back("crc_pass");
      expected.push_back($sformatf("%0d", want.crc_pass));
      observed.push_back($sformatf("%0d", got.crc_pass));
    end
    if (got.message != want.message) begin
      field.push_back("message");
      expected.push_back($sformatf("%064h", want.message));
      observed.push_back($sformatf("%064h", got.message));
    end
    if (report) begin
      foreach (field[k]) begin
        fail_field(got.channel, want.burst_seq, want.index, field[k],
                   $sformatf("%s (expected.txt line %0d)", expected[k], want.file_line), observed[k]);
      end
    end
    return field.size() == 0;
  endfunction

  // Check the fields that every record must hold, whatever was sent.
  function automatic void check_fields(input record_fields_t got, input longint unsigned now);
    bit [31:0] value;
    bit [31:0] field;
    if (got.record_seq != next_record_seq) begin
      fail_field(got.channel, got.burst_seq, got.index, "record_seq",
                 $sformatf("%0d", next_record_seq), $sformatf("%0d", got.record_seq));
    end
    next_record_seq = got.record_seq + 1;
    if (got.info[31:18] != 0) begin
      fail_field(got.channel, got.burst_seq, got.index, "info_reserved", "0",
                 $sformatf("0x%04h", got.info[31:18]));
    end
    if (got.last_word != 0) begin
      fail_field(got.channel, got.burst_seq, got.index, "bytes_60_63", "0",
                 $sformatf("0x%08h", got.last_word));
    end
    if (got.rate == 3) fail_field(got.channel, got.burst_seq, got.index, "rate", "0 to 2", "3");
    if (got.index >= got.count) begin
      fail_field(got.channel, got.burst_seq, got.index, "index",
                 $sformatf("below the count %0d", got.count), $sformatf("%0d", got.index));
    end
    value = crc_check_value(got.message, crc);
    if (got.check_value != value) begin
      fail_field(got.channel, got.burst_seq, got.index, "check_value", $sformatf("0x%08h", value),
                 $sformatf("0x%08h", got.check_value));
    end
    field = crc_field(got.message, crc.degree);
    if (got.crc_pass != int'(field == value)) begin
      fail_field(got.channel, got.burst_seq, got.index, "crc_pass",
                 $sformatf("%0d (CRC field 0x%08h, V 0x%08h)", field == value, field, value),
                 $sformatf("%0d", got.crc_pass));
    end
    if (got.station_time < time_base + lanes_start || got.station_time > now) begin
      fail_field(got.channel, got.burst_seq, got.index, "station_time",
                 $sformatf("%0d to %0d", time_base + lanes_start, now),
                 $sformatf("%0d", got.station_time));
    end
  endfunction

  // Track the records of one burst: indices in order, the same burst fields, exactly N.
  function automatic void check_burst(input record_fields_t got);
    int c;
    c = got.channel;
    if (closed[c] && got.burst_seq == closed_seq[c]) begin
      fail_field(c, got.burst_seq, got.index, "after_restart",
                 "no record of a burst cut by the ring restart", "a record");
    end
    if (open[c] && got.burst_seq == open_seq[c]) begin
      if (got.index != open_next[c]) begin
        fail_field(c, got.burst_seq, got.index, "burst_index", $sformatf("%0d", open_next[c]),
                   $sformatf("%0d", got.index));
      end
      if (got.count != open_count[c]) begin
        fail_field(c, got.burst_seq, got.index, "burst_count", $sformatf("%0d", open_count[c]),
                   $sformatf("%0d", got.count));
      end
      if (got.rate != open_rate[c]) begin
        fail_field(c, got.burst_seq, got.index, "burst_rate", $sformatf("%0d", open_rate[c]),
                   $sformatf("%0d", got.rate));
      end
      if (got.spare != open_spare[c]) begin
        fail_field(c, got.burst_seq, got.index, "burst_spare", $sformatf("%0d", open_spare[c]),
                   $sformatf("%0d", got.spare));
      end
      if (got.station_time != open_time[c]) begin
        fail_field(c, got.burst_seq, got.index, "burst_station_time",
                   $sformatf("%0d", open_time[c]), $sformatf("%0d", got.station_time));
      end
    end else begin
      if (open[c] && open_next[c] != open_count[c] && !stop_allowed
          && open_presence[c] != PresencePrefix) begin
        fail_field(c, open_seq[c], open_next[c], "burst_records",
                   $sformatf("%0d records", open_count[c]),
                   $sformatf("%0d before burst %0d", open_next[c], got.burst_seq));
      end
      if (seen[c] && (((got.burst_seq - open_seq[c]) & 32'hFFFF) == 0
                      || ((got.burst_seq - open_seq[c]) & 32'hFFFF) >= 32'h8000)) begin
        fail_field(c, got.burst_seq, got.index, "burst_order",
                   $sformatf("a burst after %0d", open_seq[c]), $sformatf("%0d", got.burst_seq));
      end
      if (got.index != 0) begin
        fail_field(c, got.burst_seq, got.index, "burst_index", "0 at the burst's first record",
                   $sformatf("%0d", got.index));
      end
      open_seq[c] = got.burst_seq;
      open_count[c] = got.count;
      open_rate[c] = got.rate;
      open_spare[c] = got.spare;
      open_time[c] = got.station_time;
      seen[c] = 1;
    end
    open[c] = 1;
    open_next[c] = got.index + 1;
  endfunction

  // Find the expected record of the same channel, enable, burst and index, whatever its
  // content, or -1.
  function automatic int same_place(input record_fields_t got);
    foreach (expected_all[n]) begin
      if (!found[n] && expected_all[n].channel == got.channel
          && expected_all[n].enable == channel_enable[got.channel]
          && expected_all[n].burst_seq == got.burst_seq && expected_all[n].index == got.index) begin
        return n;
      end
    end
    return -1;
  endfunction

  // Find the expected record that a record answers.
  function automatic int match(input record_fields_t got, input int slot);
    if (exact) begin
      // Pass over bursts that may be missing, up to the record's own burst.
      while (pending[got.channel].size() > 0 && pending[got.channel][0].presence != PresenceRequired
             && pending[got.channel][0].burst_seq != got.burst_seq) begin
        void'(pending[got.channel].pop_front());
      end
      if (pending[got.channel].size() == 0) begin
        fail_field(got.channel, got.burst_seq, got.index, "unexpected_record",
                   "no further record of the channel",
                   $sformatf("record %0d in slot %0d", got.record_seq, slot));
        return -1;
      end
      if (!same(got, pending[got.channel][0], 1)) begin
        void'(pending[got.channel].pop_front());
        return -1;
      end
      open_presence[got.channel] = pending[got.channel][0].presence;
      void'(pending[got.channel].pop_front());
    end
    foreach (expected_all[n]) begin
      if (!found[n] && expected_all[n].channel == got.channel
          && expected_all[n].enable == channel_enable[got.channel] && (exact ? same(
              got, expected_all[n], 0
          ) : got.message == expected_all[n].message)) begin
        found[n] = 1;
        return n;
      end
    end
    if (exact) begin
      fail_field(got.channel, got.burst_seq, got.index, "expected_list",
                 "the matched record in the list", "none");
    end
    return -1;
  endfunction

  // Check one record read from the ring.
  task automatic check_record(input record_t record, input int slot, input longint response_at);
    record_fields_t got;
    int n;
    longint accepted;
    longint latency;
    got = unpack_record(record);
    records++;
    if (first_response < 0 || response_at < first_response) first_response = response_at;
    if (response_at > last_response) last_response = response_at;
    check_fields(got, time_base + response_at);
    check_burst(got);
    if (got.channel == dump_channel && dump_fd != 0) begin
      $fdisplay(dump_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %08h %064h %0d",
                got.burst_seq, got.index, got.count, got.rate, got.spare, got.crc_pass, got.lock,
                got.alarm, got.bit_errors, got.snr, got.frequency, got.check_value, got.message,
                got.station_time - time_base - lanes_start);
    end
    n = match(got, slot);
    if (n < 0) begin
      int place;

      // Compare the model's fields of a record that differs in content, so that every symptom
      // of it is reported.
      unmatched++;
      place = exact ? same_place(got) : -1;
      if (place >= 0) check_model_fields(got, place);
      return;
    end
    matched++;
    last_match = n;
    check_model_fields(got, n);

    // Measure latency from the last sample of the burst. Records before the last one
    // may be written while the burst is still arriving, which meets the bound.
    accepted = rb_tb.line_accept(got.channel / LaneChannels, expected_all[n].last_line);
    if ((accepted < 0 || accepted > response_at) && got.index + 1 < got.count) begin
      return;
    end
    if (accepted < 0 || accepted > response_at) begin
      fail_field(got.channel, got.burst_seq, got.index, "latency",
                 $sformatf("written after line %0d was accepted (clock %0d)",
                           expected_all[n].last_line, accepted),
                 $sformatf("written at clock %0d", response_at));
      return;
    end
    if (got.station_time > time_base + accepted) begin
      fail_field(got.channel, got.burst_seq, got.index, "station_time",
                 $sformatf("at most %0d, the burst's last sample", time_base + accepted),
                 $sformatf("%0d", got.station_time));
    end
    latency = response_at - accepted;
    if (latency > worst_latency) begin
      worst_latency = latency;
      worst_channel = got.channel;
      worst_burst   = got.burst_seq;
    end
    if (clocks_to_us(latency) > latency_limit_us) begin
      over_limit++;
      fail_field(got.channel, got.burst_seq, got.index, "latency",
                 $sformatf("at most %.2f us", latency_limit_us),
                 $sformatf("%.2f us", clocks_to_us(latency)));
    end
    if (records % 100 == 0) $display("ring: %0d records checked", records);
  endtask

  // End a channel's enable: every record of it still expected must be one that may be missing.
  function automatic void end_enable(input int c);
    int dropped;
    dropped = 0;
    while (pending[c].size() > 0 && pending[c][0].enable == channel_enable[c]) begin
      if (pending[c][0].presence == PresenceRequired) begin
        fail_field(c, pending[c][0].burst_seq, pending[c][0].index, "missing_record",
                   $sformatf("expected.txt line %0d before the disable", pending[c][0].file_line),
                   "none");
      end
      void'(pending[c].pop_front());
      dropped++;
    end
    if (open[c] && open_next[c] != open_count[c] && open_presence[c] != PresencePrefix) begin
      fail_field(c, open_seq[c], open_next[c], "burst_records",
                 $sformatf("%0d records", open_count[c]),
                 $sformatf("%0d at the disable", open_next[c]));
    end
    $display("ring: channel %0d enable %0d ended, %0d expected records not written", c,
             channel_enable[c], dropped);
    open[c]   = 0;
    seen[c]   = 0;
    closed[c] = 0;
    channel_enable[c]++;
  endfunction

  // After a ring restart, no record of a burst that was open before it may appear, and the
  // record sequence numbers go on from the writes issued so far.
  function automatic void ring_restart(input int unsigned writes_issued);
    for (int c = 0; c < Channels; c++) begin
      if (open[c] && open_next[c] != open_count[c]) begin
        if (open_presence[c] != PresencePrefix) begin
          fail_field(c, open_seq[c], open_next[c], "burst_records",
                     $sformatf("%0d records or a prefix burst", open_count[c]),
                     $sformatf("%0d at the ring restart", open_next[c]));
        end
        closed[c] = 1;
        closed_seq[c] = open_seq[c];
      end
      open[c] = 0;
    end
    next_record_seq = writes_issued;
    $display("ring: restarted, next record sequence number %0d", writes_issued);
  endfunction

  // Count the expected bursts of a channel that did not deliver every record.
  function automatic int incomplete(input int c);
    int count;
    int n;
    count = 0;
    n = 0;
    while (n < expected_all.size()) begin
      bit whole;
      int first;
      first = n;
      whole = 1;
      while (n < expected_all.size() && expected_all[n].channel == expected_all[first].channel
             && expected_all[n].enable == expected_all[first].enable
             && expected_all[n].burst_seq == expected_all[first].burst_seq) begin
        whole &= found[n];
        n++;
      end
      if (expected_all[first].channel == c && !whole) count++;
    end
    return count;
  endfunction

  // Tell whether a channel has expected records.
  function automatic bit has_channel(input int c);
    foreach (expected_all[n]) if (expected_all[n].channel == c) return 1;
    return 0;
  endfunction

  // Report what is missing and the measured latency.
  task automatic final_report(input real min_found_percent);
    int  missing;
    real found_percent;
    missing = 0;
    foreach (found[n]) if (!found[n]) missing++;
    for (int c = 0; c < Channels; c++) begin
      if (open[c] && open_next[c] != open_count[c] && !stop_allowed
          && open_presence[c] != PresencePrefix) begin
        fail_field(c, open_seq[c], open_next[c], "burst_records",
                   $sformatf("%0d records", open_count[c]),
                   $sformatf("%0d at the end", open_next[c]));
      end
      while (pending[c].size() > 0 && pending[c][0].presence != PresenceRequired) begin
        void'(pending[c].pop_front());
      end
      if (exact && !stop_allowed) begin
        foreach (pending[c][k]) begin
          if (pending[c][k].presence != PresenceRequired) continue;
          fail_field(c, pending[c][k].burst_seq, pending[c][k].index, "missing_record",
                     $sformatf("expected.txt line %0d", pending[c][k].file_line), "none");
        end
      end
    end
    found_percent = expected_all.size() > 0 ? 100.0 * real'(expected_all.size() - missing)
        / real'(expected_all.size()) : 0.0;
    if (!exact && found_percent < min_found_percent) begin
      fail($sformatf(
           "found %.2f%% of the expected messages, below %.2f%%", found_percent, min_found_percent
           ));
    end
    $display("ring: %0d records, %0d matched, %0d unmatched, %0d of %0d expected not found",
             records, matched, unmatched, missing, expected_all.size());
    report_fields();
    foreach (failures_by_kind[kind]) begin
      $display("ring: %0d failed checks of %s", failures_by_kind[kind], kind);
    end
    if (last_response > first_response) begin
      $display("ring: %0d records from clock %0d to %0d, %.1f Mbit/s of messages", records,
               first_response, last_response,
               real'(records) * 256.0 * ClockMhz / real'(last_response - first_response));
    end
    if (worst_latency >= 0) begin
      $display("ring: worst latency %.2f us (channel %0d burst %0d), limit %.2f us", clocks_to_us(
               worst_latency), worst_channel, worst_burst, latency_limit_us);
    end else begin
      $display("ring: no latency measured");
    end
  endtask

endmodule
