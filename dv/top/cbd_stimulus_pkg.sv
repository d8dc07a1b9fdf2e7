// Stimulus file reader for the top-level testbench
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off DECLFILENAME
package cbd_stimulus_pkg;

  localparam int LINKS_MAX = 32;
  localparam int MESSAGES_MAX = 20;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    longint      cycle;
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          check;
    logic [1:0]  resp;
    bit          near;
    longint      lead;
    int          line;
  } reg_access_t;

  // Background traffic of one link between two cycles, drawn by its detector
  class cbd_poisson_span;
    longint first;
    longint last;
    longint seed;
    real    rate = 0.0178;
    int     heartbeat = 64;
    int     late_low = 0;
    int     late_high = 896;
    real    inwindow = 0.6;
    real    pileup = 0.0;
    int     dead_low = 0;
    int     dead_high = 0;
    longint dead_from = 0;
    int     energy_low = 0;
    int     energy_high = 1023;
    longint begin_units = -1;
    bit     epochs = 1'b1;
    longint quiet_first[$];
    longint quiet_last[$];
  endclass

  // Local time of a cycle from the time base loads (cycle, tick) the scenario gives
  function automatic longint timebase_local_time(longint at, longint cycles[$], longint ticks[$]);
    longint since = 0;
    longint base = 0;
    foreach (cycles[index]) begin
      if (cycles[index] > at) break;
      since = cycles[index];
      base = ticks[index];
    end
    return base + at - since;
  endfunction

  // A run can hold millions of word lines, so tokens stay as positions in the line and numbers
  // are read in place.
  class cbd_stimulus;
    localparam int TOKENS_MAX = 20;

    // Contents
    string       build_name = "";
    longint      frame_len_min = -1;
    bit          mem_given = 1'b0;
    int unsigned mem_stall = 0;
    int unsigned mem_seed = 0;
    longint      mem_errors[$];
    int unsigned host_period = 0;
    int unsigned host_max = 0;
    reg_access_t reg_accesses[$];
    longint      sync_cycles[$];
    longint      reset_start[$];
    longint      reset_length[$];
    longint      end_cycle = -1;
    longint      word_cycle[LINKS_MAX][$];
    logic [63:0] word_data[LINKS_MAX][$];
    longint      words_total = 0;
    longint      rise_after[LINKS_MAX][$];
    longint      rise_offset[LINKS_MAX][$];
    logic [63:0] rise_data[LINKS_MAX][$];
    cbd_poisson_span spans[LINKS_MAX][$];
    longint      timebase_cycle[$];
    longint      timebase_tick[$];

    // Checker directives the testbench acts on
    bit          busy_exact = 1'b0;
    longint      hold_reset[$];

    // Lines the model reads besides the words, in file order
    string       kept_lines[$];
    int unsigned errors = 0;

    // Limits of the testbench that reads it
    int          num_links;
    int          addr_w;

    // Current line
    string       line;
    int          token_count;
    int          token_start[TOKENS_MAX];
    int          token_end[TOKENS_MAX];

    function new(int links, int address_width);
      num_links = links;
      addr_w = address_width;
    endfunction

    function void split();
      int         start = -1;
      logic [7:0] character;
      token_count = 0;
      for (int index = 0; index <= line.len(); index++) begin
        character = (index < line.len()) ? line.getc(index) : 8'h0A;
        if (character == " " || character == 8'h09 || character == 8'h0A || character == 8'h0D ||
            character == "#") begin
          if (start >= 0) begin
            if (token_count < TOKENS_MAX) begin
              token_start[token_count] = start;
              token_end[token_count] = index;
            end
            token_count++;
          end
          start = -1;
          if (character == "#") break;
        end else if (start < 0) begin
          start = index;
        end
      end
    endfunction

    function bit token_is(int token, string word);
      if (token_end[token] - token_start[token] != word.len()) return 1'b0;
      for (int index = 0; index < word.len(); index++) begin
        if (line.getc(token_start[token] + index) != word.getc(index)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function string token_text(int token);
      return line.substr(token_start[token], token_end[token] - 1);
    endfunction

    function bit hex_digits(int first, int last, output logic [63:0] value);
      logic [7:0] character;
      value = '0;
      if (last <= first || last - first > 16) return 1'b0;
      for (int index = first; index < last; index++) begin
        character = line.getc(index);
        if (character >= "0" && character <= "9") value = {value[59:0], 4'(character - 8'd48)};
        else if (character >= "a" && character <= "f") value = {value[59:0], 4'(character - 8'd87)};
        else if (character >= "A" && character <= "F") value = {value[59:0], 4'(character - 8'd55)};
        else return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit has_hex_prefix(int token);
      return token_end[token] - token_start[token] > 2 && line.getc(token_start[token]) == "0" &&
             (line.getc(token_start[token] + 1) == "x" || line.getc(token_start[token] + 1) == "X");
    endfunction

    // Hex, with or without 0x
    function bit token_hex(int token, output logic [63:0] value);
      if (has_hex_prefix(token)) return hex_digits(token_start[token] + 2, token_end[token], value);
      return hex_digits(token_start[token], token_end[token], value);
    endfunction

    // Decimal unless it starts with 0x
    function bit token_number(int token, output logic [63:0] value);
      logic [7:0] character;
      value = '0;
      if (has_hex_prefix(token)) return hex_digits(token_start[token] + 2, token_end[token], value);
      if (token_end[token] - token_start[token] > 18) return 1'b0;
      for (int index = token_start[token]; index < token_end[token]; index++) begin
        character = line.getc(index);
        if (character < "0" || character > "9") return 1'b0;
        value = value * 10 + 64'(character - 8'd48);
      end
      return 1'b1;
    endfunction

    function bit token_response(int token, output logic [1:0] resp);
      resp = RESP_OKAY;
      if (token_is(token, "OKAY")) return 1'b1;
      resp = RESP_SLVERR;
      return token_is(token, "SLVERR");
    endfunction

    // One link word: strictly later than the previous word of its link
    function bit parse_word();
      logic [63:0] value[3];
      longint      cycle;
      int          link;
      int          last;

      if (!token_number(1, value[0]) || !token_number(2, value[1]) || !token_hex(3, value[2]) ||
          value[1] >= 64'(num_links)) begin
        return 1'b0;
      end
      cycle = longint'(value[0]);
      link = int'(value[1]);
      last = word_cycle[link].size() - 1;
      if (last >= 0 && cycle <= word_cycle[link][last]) return 1'b0;
      word_cycle[link].push_back(cycle);
      word_data[link].push_back(value[2]);
      words_total++;
      return 1'b1;
    endfunction

    // rise <cycle> <link> <offset> <data>: offered <offset> cycles after the first rise of TREADY
    // at or after <cycle>, with its time field taken relative to local time then
    function bit parse_rise();
      logic [63:0] value[4];
      int          link;
      int          last;

      if (!token_number(1, value[0]) || !token_number(2, value[1]) ||
          !token_number(3, value[2]) || !token_hex(4, value[3]) || value[1] >= 64'(num_links) ||
          value[2] == 0) begin
        return 1'b0;
      end
      link = int'(value[1]);
      last = rise_after[link].size() - 1;
      if (last >= 0 && (longint'(value[0]) < rise_after[link][last] ||
                        (longint'(value[0]) == rise_after[link][last] &&
                         longint'(value[2]) <= rise_offset[link][last]))) begin
        return 1'b0;
      end
      rise_after[link].push_back(longint'(value[0]));
      rise_offset[link].push_back(longint'(value[2]));
      rise_data[link].push_back(value[3]);
      words_total++;
      return 1'b1;
    endfunction

    function bit parse_option(cbd_poisson_span span, string text);
      int    equals = -1;
      string key;
      string value;
      longint first;
      longint last;
      int    start;

      for (int index = 0; index < text.len(); index++) begin
        if (text.getc(index) == "=") begin
          equals = index;
          break;
        end
      end
      if (equals <= 0 || equals == text.len() - 1) return 1'b0;
      key = text.substr(0, equals - 1);
      value = text.substr(equals + 1, text.len() - 1);

      case (key)
        "seed":      return $sscanf(value, "%d", span.seed) == 1;
        "rate":      return $sscanf(value, "%f", span.rate) == 1 && span.rate >= 0.0;
        "heartbeat": return $sscanf(value, "%d", span.heartbeat) == 1 && span.heartbeat > 0;
        "lateness":  return $sscanf(value, "%d:%d", span.late_low, span.late_high) == 2;
        "inwindow":  return $sscanf(value, "%f", span.inwindow) == 1;
        "pileup":    return $sscanf(value, "%f", span.pileup) == 1;
        "dead":      return $sscanf(value, "%d:%d", span.dead_low, span.dead_high) == 2;
        "dead_from": return $sscanf(value, "%d", span.dead_from) == 1;
        "energy":    return $sscanf(value, "%d:%d", span.energy_low, span.energy_high) == 2;
        "begin":     return $sscanf(value, "%d", span.begin_units) == 1;
        "epochs":    begin
          span.epochs = (value == "1");
          return value == "0" || value == "1";
        end
        "quiet": begin
          start = 0;
          for (int index = 0; index <= value.len(); index++) begin
            if (index == value.len() || value.getc(index) == ",") begin
              if ($sscanf(value.substr(start, index - 1), "%d:%d", first, last) != 2) return 1'b0;
              span.quiet_first.push_back(first);
              span.quiet_last.push_back(last);
              start = index + 1;
            end
          end
          return 1'b1;
        end
        default: return 1'b0;
      endcase
    endfunction

    // poisson <first> <last> <link> key=value ..., spans of one link must not overlap
    function bit parse_poisson();
      logic [63:0]     value[3];
      cbd_poisson_span span;
      int              link;
      int              count;

      if (!token_number(1, value[0]) || !token_number(2, value[1]) ||
          !token_number(3, value[2]) || value[2] >= 64'(num_links) || value[1] < value[0]) begin
        return 1'b0;
      end
      span = new();
      span.first = longint'(value[0]);
      span.last = longint'(value[1]);
      link = int'(value[2]);
      for (int token = 4; token < token_count; token++) begin
        if (!parse_option(span, token_text(token))) return 1'b0;
      end
      if (span.late_low < 0 || span.late_high < span.late_low) return 1'b0;
      if (span.dead_high < span.dead_low) return 1'b0;
      count = spans[link].size();
      if (count != 0 && spans[link][count-1].last >= span.first) return 1'b0;
      spans[link].push_back(span);
      return 1'b1;
    endfunction

    // reg <cycle> W <addr> <data> [<response> [<wstrb>]] or reg <cycle> R <addr> [<data>]
    function bit parse_access();
      logic [63:0] value;
      reg_access_t access;
      bit          ok;

      access = '{cycle: 0, write: 1'b0, addr: '0, data: '0, strb: 4'hF, check: 1'b0,
                 resp: RESP_OKAY, near: 1'b0, lead: 0, line: -1};
      if (!token_number(1, value)) return 1'b0;
      access.cycle = longint'(value);
      if (!token_number(3, value) || value >= (64'd1 << addr_w)) return 1'b0;
      access.addr = value[15:0];

      if (token_is(2, "W") && token_count inside {[5:7]}) begin
        ok = token_number(4, value) && value[63:32] == '0;
        access.write = 1'b1;
        access.data = value[31:0];
        if (ok && token_count >= 6) begin
          ok = token_response(5, access.resp);
          access.check = 1'b1;
        end
        if (ok && token_count == 7) begin
          ok = token_number(6, value) && value <= 64'hF;
          access.strb = value[3:0];
        end
      end else if (token_is(2, "R") && token_count inside {4, 5}) begin
        ok = 1'b1;
        if (token_count == 5) begin
          ok = token_number(4, value) && value[63:32] == '0;
          access.data = value[31:0];
          access.check = 1'b1;
        end
      end else begin
        ok = 1'b0;
      end

      return push_access(ok, access);
    endfunction

    // Accesses run in file order, so their cycles must not go back
    function bit push_access(bit ok, reg_access_t access);
      if (ok && reg_accesses.size() != 0 &&
          access.cycle < reg_accesses[reg_accesses.size()-1].cycle) begin
        ok = 1'b0;
      end
      if (ok) reg_accesses.push_back(access);
      return ok;
    endfunction

    // arm_near <cycle> <lead>: read WMARK_LO, write APPLY_TIME_LO <lead> ticks past it and
    // COMMAND.ARM at once, then read WMARK_LO again. The testbench puts the four accesses as it
    // made them in place of this line in the sent stimulus.
    function bit parse_arm_near();
      logic [63:0] value[2];
      reg_access_t access;

      if (!token_number(1, value[0]) || !token_number(2, value[1])) return 1'b0;
      access = '{cycle: longint'(value[0]), write: 1'b1, addr: '0, data: '0, strb: 4'hF,
                 check: 1'b0, resp: RESP_OKAY, near: 1'b1, lead: longint'(value[1]),
                 line: int'(kept_lines.size())};
      kept_lines.push_back({"# ", line});
      return push_access(1'b1, access);
    endfunction

    // Local time as the scenario expects it
    function longint local_time(longint at);
      return timebase_local_time(at, timebase_cycle, timebase_tick);
    endfunction

    // #@ busy_exact asks for the busy tick spans to be compared to the tick, which only the
    // testbench and the checker read, so the line is not passed on to the model. A cycle after
    // #@ reset_outstanding names a reset that must find bursts outstanding, and #@ latency
    // holds singles behind a sorter stall to the release bound as well.
    function bit parse_directive();
      logic [63:0] value;
      string       whole;

      whole = line;
      line = line.substr(2, line.len() - 1);
      split();
      if (token_count == 1 && token_is(0, "busy_exact")) begin
        busy_exact = 1'b1;
        return 1'b1;
      end
      kept_lines.push_back(whole);
      if (token_count == 2 && token_is(0, "reset_outstanding")) begin
        if (!token_number(1, value)) return 1'b0;
        hold_reset.push_back(longint'(value));
      end
      return 1'b1;
    endfunction

    function bit parse_line();
      logic [63:0] value[2];

      if (token_count > TOKENS_MAX) return 1'b0;
      if (line.len() >= 2 && line.substr(0, 1) == "#@") return parse_directive();

      // Words make up nearly all of a file, so they go first
      if (token_count == 4 && token_is(0, "word")) return parse_word();
      if (token_count >= 4 && token_is(0, "poisson")) return parse_poisson();
      if (token_count == 5 && token_is(0, "rise")) return parse_rise();
      if (token_count == 3 && token_is(0, "arm_near")) return parse_arm_near();
      if (token_count == 3 && token_is(0, "timebase")) begin
        if (!token_number(1, value[0]) || !token_number(2, value[1])) return 1'b0;
        timebase_cycle.push_back(longint'(value[0]));
        timebase_tick.push_back(longint'(value[1]));
        return 1'b1;
      end
      kept_lines.push_back(line);
      if (token_count == 0) return 1'b1;
      if (token_count >= 4 && token_is(0, "reg")) return parse_access();

      if (token_count == 2 && token_is(0, "build")) begin
        build_name = token_text(1);
        return 1'b1;
      end
      if (token_count == 2 && token_is(0, "frame_len_min")) begin
        if (!token_number(1, value[0])) return 1'b0;
        frame_len_min = longint'(value[0]);
        return 1'b1;
      end
      if (token_count == 3 && token_is(0, "mem")) begin
        if (!token_number(1, value[0]) || !token_number(2, value[1]) || value[0] > 100) return 1'b0;
        mem_given = 1'b1;
        mem_stall = int'(value[0]);
        mem_seed = int'(value[1]);
        return 1'b1;
      end
      if (token_count == 2 && token_is(0, "mem_error")) begin
        if (!token_number(1, value[0])) return 1'b0;
        mem_errors.push_back(longint'(value[0]));
        return 1'b1;
      end
      if (token_count == 3 && token_is(0, "host")) begin
        if (!token_number(1, value[0]) || !token_number(2, value[1])) return 1'b0;
        host_period = int'(value[0]);
        host_max = int'(value[1]);
        return 1'b1;
      end
      if (token_count == 2 && token_is(0, "sync")) begin
        if (!token_number(1, value[0])) return 1'b0;
        sync_cycles.push_back(longint'(value[0]));
        return 1'b1;
      end
      if (token_count == 3 && token_is(0, "reset")) begin
        if (!token_number(1, value[0]) || !token_number(2, value[1]) || value[1] == 0) return 1'b0;
        reset_start.push_back(longint'(value[0]));
        reset_length.push_back(longint'(value[1]));
        return 1'b1;
      end
      if (token_count == 2 && token_is(0, "end")) begin
        if (!token_number(1, value[0])) return 1'b0;
        end_cycle = longint'(value[0]);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= MESSAGES_MAX) $display("ERROR tb: %s", message);
    endfunction

    function void load(string path);
      int file;
      int line_number = 0;

      file = $fopen(path, "r");
      if (file == 0) begin
        error($sformatf("cannot open stimulus %s", path));
        return;
      end

      while ($fgets(line, file) != 0) begin
        line_number++;
        if (line.len() != 0 && line.getc(line.len() - 1) == 8'h0A) begin
          line = line.substr(0, line.len() - 2);
        end
        split();
        if (!parse_line()) begin
          error($sformatf("%s line %0d not understood (%s)", path, line_number, token_text(0)));
        end
      end
      $fclose(file);

      if (build_name == "") error("stimulus has no build line");
      if (end_cycle < 0) error("stimulus has no end line");
      sync_cycles.sort();
    endfunction

  endclass

endpackage
