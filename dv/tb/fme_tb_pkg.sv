package fme_tb_pkg;

  typedef logic [255:0] beat_t;
  typedef longint unsigned addr_t;

  // memory contents, one 256-bit beat per key (address >> 5)
  beat_t memory[addr_t];
  bit    dut_written[addr_t];
  longint unsigned junk_seed = 64'h9e37_79b9_7f4a_7c15;

  // read and write error ranges, byte addresses, inclusive
  addr_t read_error_lo[$];
  addr_t read_error_hi[$];
  addr_t write_error_lo[$];
  addr_t write_error_hi[$];

  // first byte of every write burst answered with SLVERR
  addr_t failed_writes[$];

  // ranges that fail their first read only
  addr_t read_error_once_lo[$];
  addr_t read_error_once_hi[$];

  // beats that fail the first read burst carrying them, the rest of that burst answered OKAY
  addr_t read_error_beat_once[$];

  // ranges whose read bursts get no data until the host releases them
  addr_t read_hold_lo[$];
  addr_t read_hold_hi[$];

  // output buffers closed by an abort, and spans of an aborted context until its next submit
  addr_t write_fence_lo[$];
  addr_t write_fence_hi[$];
  addr_t read_fence_lo[$];
  addr_t read_fence_hi[$];
  int    read_fence_ctx[$];

  // check counters
  int checks_passed = 0;
  int checks_failed = 0;
  int failure_print_limit = 200;
  int failures_printed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      failures_printed++;
      if (failures_printed <= failure_print_limit) $display("FAIL: %s (time %0t)", what, $time);
      if (failures_printed == failure_print_limit) $display("FAIL: further failures are counted only");
    end
  endfunction

  // a failure printed only while its own budget lasts, so that one flood does not hide the rest
  function automatic void check_limited(bit ok, string what, ref int printed, input int limit = 20);
    if (ok) begin
      checks_passed++;
    end else if (printed < limit) begin
      printed++;
      check(1'b0, what);
    end else begin
      checks_failed++;
    end
  endfunction

  // per-cycle protocol checks count only their failures
  function automatic void expect_that(bit ok, string what);
    if (!ok) check(1'b0, what);
  endfunction

  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // deterministic junk for every beat never loaded or written
  function automatic beat_t junk_beat(addr_t beat_index);
    beat_t value;
    for (int word = 0; word < 4; word++)
      value[64*word+:64] = mix64(junk_seed ^ (beat_index << 2) ^ longint'(word));
    return value;
  endfunction

  function automatic beat_t read_beat(addr_t byte_address);
    addr_t beat_index = byte_address >> 5;
    if (memory.exists(beat_index)) return memory[beat_index];
    return junk_beat(beat_index);
  endfunction

  function automatic void write_beat(addr_t byte_address, beat_t data, logic [31:0] strobe);
    addr_t beat_index = byte_address >> 5;
    beat_t value = read_beat(byte_address);
    for (int byte_lane = 0; byte_lane < 32; byte_lane++)
      if (strobe[byte_lane]) value[8*byte_lane+:8] = data[8*byte_lane+:8];
    memory[beat_index] = value;
  endfunction

  // little-endian byte-granular access for the host side
  function automatic void write_bytes(addr_t byte_address, longint unsigned value, int count);
    beat_t data = '0;
    logic [31:0] strobe = '0;
    int offset = int'(byte_address & 31);
    for (int index = 0; index < count; index++) begin
      data[8*(offset+index)+:8] = value[8*index+:8];
      strobe[offset+index] = 1'b1;
    end
    write_beat(byte_address, data, strobe);
  endfunction

  function automatic bit in_ranges(addr_t first, addr_t last, ref addr_t lo[$], ref addr_t hi[$]);
    foreach (lo[index]) if (first <= hi[index] && last >= lo[index]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit read_error_at(addr_t first, addr_t last);
    return in_ranges(first, last, read_error_lo, read_error_hi);
  endfunction

  function automatic bit read_error_once_at(addr_t first, addr_t last);
    foreach (read_error_once_lo[index])
      if (first <= read_error_once_hi[index] && last >= read_error_once_lo[index]) begin
        read_error_once_lo.delete(index);
        read_error_once_hi.delete(index);
        return 1'b1;
      end
    return 1'b0;
  endfunction

  // beat of the burst that fails, or -1
  function automatic int read_error_beat_once_at(addr_t first, addr_t last);
    foreach (read_error_beat_once[index])
      if (read_error_beat_once[index] >= first && read_error_beat_once[index] <= last) begin
        int beat = int'((read_error_beat_once[index] - first) >> 5);
        read_error_beat_once.delete(index);
        return beat;
      end
    return -1;
  endfunction

  function automatic bit read_hold_at(addr_t first, addr_t last);
    return in_ranges(first, last, read_hold_lo, read_hold_hi);
  endfunction

  function automatic bit write_error_at(addr_t first, addr_t last);
    return in_ranges(first, last, write_error_lo, write_error_hi);
  endfunction

  // number token: 0x prefix is hex, anything else decimal
  function automatic longint parse_number(string token, output bit ok);
    longint value = 0;
    bit negative = 0;
    int start = 0;
    ok = token.len() > 0;
    if (!ok) return 0;
    if (token.getc(0) == "-") begin
      negative = 1;
      start = 1;
    end
    if (token.len() > start + 2 && token.getc(start) == "0" &&
        (token.getc(start + 1) == "x" || token.getc(start + 1) == "X")) begin
      for (int index = start + 2; index < token.len(); index++) begin
        byte character = token.getc(index);
        int digit;
        if (character >= "0" && character <= "9") digit = character - "0";
        else if (character >= "a" && character <= "f") digit = character - "a" + 10;
        else if (character >= "A" && character <= "F") digit = character - "A" + 10;
        else if (character == "_") continue;
        else begin
          ok = 0;
          digit = 0;
        end
        value = (value << 4) | longint'(digit);
      end
    end else begin
      if (token.len() <= start) ok = 0;
      for (int index = start; index < token.len(); index++) begin
        byte character = token.getc(index);
        if (character >= "0" && character <= "9") value = value * 10 + longint'(character - "0");
        else ok = 0;
      end
    end
    return negative ? -value : value;
  endfunction

  function automatic void split_words(string line, ref string words[$]);
    int first = -1;
    int stop = line.len();
    words.delete();
    for (int index = 0; index < line.len(); index++)
      if (line.getc(index) == "#") begin
        stop = index;
        break;
      end
    for (int index = 0; index <= stop; index++) begin
      bit blank = index == stop || line.getc(index) inside {" ", "\t", "\n", 8'd13};
      if (!blank && first < 0) first = index;
      if (blank && first >= 0) begin
        words.push_back(line.substr(first, index - 1));
        first = -1;
      end
    end
  endfunction

  function automatic bit parse_hex256(string token, output beat_t value);
    value = '0;
    if (token.len() != 64) return 1'b0;
    for (int index = 0; index < 64; index++) begin
      byte character = token.getc(index);
      logic [3:0] digit;
      if (character >= "0" && character <= "9") digit = 4'(character - "0");
      else if (character >= "a" && character <= "f") digit = 4'(character - "a" + 10);
      else if (character >= "A" && character <= "F") digit = 4'(character - "A" + 10);
      else return 1'b0;
      value = {value[251:0], digit};
    end
    return 1'b1;
  endfunction

  // beat file, lines "<address> <64 hex digits>"
  function automatic int load_beats(string path, ref beat_t beats[addr_t], output bit ok);
    int file;
    int count = 0;
    int line_number = 0;
    string line;
    string words[$];
    ok = 1'b1;
    file = $fopen(path, "r");
    if (file == 0) begin
      ok = 1'b0;
      return 0;
    end
    while ($fgets(line, file) > 0) begin
      bit number_ok;
      addr_t address;
      beat_t value;
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words[0].len() > 1 && words[0].getc(1) inside {"x", "X"}) address = addr_t'(parse_number(words[0], number_ok));
      else address = addr_t'(parse_number({"0x", words[0]}, number_ok));
      if (words.size() != 2 || !number_ok || !parse_hex256(words[1], value) || (address & 31) != 0) begin
        $display("FAIL: %s line %0d cannot be parsed: %s", path, line_number, line);
        ok = 1'b0;
        continue;
      end
      beats[address>>5] = value;
      count++;
    end
    $fclose(file);
    return count;
  endfunction

endpackage
