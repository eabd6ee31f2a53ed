// Icarus testbench that plays one event buffer case on the netlist.
module vae_gate_evb_case_tb
  import vae_gate_ram_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS    = 32
);

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned PHASES = 9;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned PREROLL_CYCLES = RESET_CYCLES + 9;  // crossing 0 phase 0 is this cycle
  localparam int unsigned WATCHDOG_CROSSINGS = 200;
  localparam int unsigned FRAME_WORDS = 6;
  localparam int unsigned APB_LIMIT_CYCLES = 36;  // access time limit of the specification
  localparam int unsigned APB_TIMEOUT_CYCLES = 64;
  localparam int unsigned MISMATCH_LIMIT = 20;
  localparam int unsigned SHOW_LIMIT = 40;
  localparam int unsigned MACROS = 3 * N_MODULES + 2;  // ring and store

  // PACKETS
  localparam logic [7:0] MARKER = 8'hEB;
  localparam int unsigned MIN_PACKET_WORDS = 3;
  localparam int unsigned MAX_PACKET_WORDS = 45;
  localparam int unsigned RUNAWAY_WORDS = 64;  // no o_ro_last by then ends the packet
  localparam int unsigned MISS_SATURATED = 255;
  localparam real UTILIZATION_TARGET = 95.0;

  localparam int PACKET_CRC_BAD = 0;
  localparam int PACKET_CRC_GOOD = 1;
  localparam int PACKET_CUT = 2;

  // CLOCK AND DUT SIGNALS
  logic                       clk;
  logic                       rst_n;
  logic                       bx_strobe;
  logic                       bcr;
  logic                       l1a;
  logic [N_MODULES-1:0]       mod_valid;
  logic [N_MODULES-1:0][63:0] mod_data;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [11:0]                paddr;
  logic [31:0]                pwdata;
  logic [31:0]                prdata;
  logic                       pready;
  logic                       pslverr;
  logic [31:0]                ro_data;
  logic                       ro_valid;
  logic                       ro_last;
  logic                       ro_ready;
  logic                       busy;
  logic                       irq;
  longint                     cycle;

  initial begin
    clk   = 1'b0;
    cycle = -1;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  vae_evb_top #(
      .N_MODULES(N_MODULES),
      .EVENTS   (EVENTS)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bx_strobe(bx_strobe),
      .i_bcr      (bcr),
      .i_l1a      (l1a),
      .i_mod_valid(mod_valid),
      .i_mod_data (mod_data),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_ro_data  (ro_data),
      .o_ro_valid (ro_valid),
      .o_ro_last  (ro_last),
      .i_ro_ready (ro_ready),
      .o_busy     (busy),
      .o_irq      (irq)
  );

  // CASE STATE
  // Icarus has no unpacked structs or associative arrays, so the schedule is
  // kept in flat arrays indexed by cycle, crossing, packet or APB operation.
  // Icarus also runs a loop on after a break or continue out of a block with
  // its own variables, so every loop here ends on its condition and a line
  // is dropped by a return from the function that handles it.
  string stim_path;
  string expect_path;
  int seed;
  int last_crossing;
  longint cycles;
  longint end_cycle;
  bit case_ready;

  string stim_text[$];
  int stim_number[$];
  string expect_text[$];
  string tokens[$];
  bit have_params;
  bit have_end;

  bit strobe_at[];
  bit bcr_at[];
  bit reset_at[];
  bit l1a_at[];
  bit link_valid[];  // cycle * N_MODULES + module
  logic [63:0] link_word[];
  int link_line[];

  longint ready_start[$];  // Y lines, sorted by cycle, file order within a cycle
  int ready_percent[$];
  logic [31:0] ready_seed[$];
  int ready_next;
  bit ready_active;
  logic [31:0] ready_state;
  int ready_level;

  longint apb_start[$];
  bit apb_write[$];
  logic [11:0] apb_addr[$];
  logic [31:0] apb_wdata[$];
  int apb_issued;
  int apb_next;
  bit apb_busy;

  int res_index[$];
  longint res_setup[$];
  longint res_done[$];
  logic [31:0] res_rdata[$];
  logic res_slverr[$];
  bit res_timeout[$];

  int packet_slots;
  int expect_kind[];  // K lines by packet index, -1 without
  int expect_line[];
  int expect_offset[];
  int expect_length[];
  logic [31:0] expect_word[$];
  longint expect_first[];  // O lines, cycle from crossing 0 phase 0
  bit has_first[];
  int expect_irq[];  // by crossing, -1 without
  longint irq_change_cycle[$];  // L lines, cycle from crossing 0 phase 0
  int irq_change_level[$];
  int expect_busy[];
  bit window_at[];  // G lines, per cycle from crossing 0 phase 0
  int windows;
  int expect_total;
  logic [31:0] expect_apb_data[];
  logic [31:0] expect_apb_mask[];
  int expect_apb_error[];
  longint expect_apb_done[];  // E lines, cycle from crossing 0 phase 0
  bit expect_apb_timed[];
  logic [31:0] apb_read_data[];
  bit apb_read_done[];
  int sum_total[$];
  int sum_first[$];
  int sum_count[$];
  int sum_operation[$];

  // RESULTS
  int unsigned packets_compared;
  int unsigned first_words_compared;
  int unsigned crcs_checked;
  int unsigned levels_compared;
  longint irq_cycles_compared;
  longint irq_cycles_differing;
  int unsigned apb_compared;
  int unsigned apb_cycles_compared;
  int unsigned apb_cycles_moved;
  longint window_cycles;
  longint window_words;
  int unsigned mismatches;
  int unsigned tb_errors;
  bit aborted;
  bit reset_reported;

  // MISMATCH REPORTING
  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= SHOW_LIMIT) $display("MISMATCH %s", text);
    if (mismatches >= MISMATCH_LIMIT) aborted = 1'b1;
  endfunction

  function automatic void tb_error(string text);
    tb_errors++;
    $display("ERROR %s", text);
  endfunction

  // TEXT PARSING
  // Icarus takes only inputs on functions, so a bad field sets bad_field
  // and the caller drops the line after reading all of its fields.
  bit bad_field;

  function automatic bit is_blank(byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'd13;
  endfunction

  function automatic void split(string line);
    int start;
    start = -1;
    tokens.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_blank(line[i])) begin
        if (start >= 0) tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic byte command_of(string token);
    return token.len() == 1 ? token[0] : "?";
  endfunction

  function automatic bit is_decimal(string token);
    bit good;
    good = token.len() != 0;
    for (int i = 0; i < token.len(); i++)
      if (!(token[i] >= "0" && token[i] <= "9") && !(i == 0 && token[i] == "-" && token.len() > 1)) good = 1'b0;
    return good;
  endfunction

  // Icarus reads "-1".atoi() as 0, so the sign is taken apart.
  function automatic int to_int(string token, string what, int line);
    string digits;
    int value;
    if (!is_decimal(token)) begin
      tb_error($sformatf("line %0d: %s '%s' is not a decimal number", line, what, token));
      bad_field = 1'b1;
      return 0;
    end
    if (token[0] != "-") return token.atoi();
    digits = token.substr(1, token.len() - 1);
    value = digits.atoi();
    return -value;
  endfunction

  // Generator seeds run up to 2^32 - 1, past the range of atoi.
  function automatic logic [31:0] to_seed(string token, int line);
    longint unsigned total;
    bit good;
    total = 0;
    good = token.len() != 0 && token.len() <= 10;
    for (int i = 0; i < token.len(); i++) begin
      if (token[i] >= "0" && token[i] <= "9") total = total * 10 + longint'(token[i] - "0");
      else good = 1'b0;
    end
    if (!good || total > 64'hFFFF_FFFF) begin
      tb_error($sformatf("line %0d: seed '%s' is not a 32-bit number", line, token));
      bad_field = 1'b1;
    end
    return total[31:0];
  endfunction

  function automatic logic [63:0] to_hex(string token, string what, int line);
    logic [63:0] value;
    bit good;
    value = '0;
    good = token.len() != 0 && token.len() <= 16;
    for (int i = 0; i < token.len(); i++) begin
      if (token[i] >= "0" && token[i] <= "9") value = {value[59:0], 4'(token[i] - "0")};
      else if (token[i] >= "a" && token[i] <= "f") value = {value[59:0], 4'(token[i] - "a" + 10)};
      else if (token[i] >= "A" && token[i] <= "F") value = {value[59:0], 4'(token[i] - "A" + 10)};
      else good = 1'b0;
    end
    if (!good) begin
      tb_error($sformatf("line %0d: %s '%s' is not a hexadecimal number", line, what, token));
      bad_field = 1'b1;
    end
    return value;
  endfunction

  // STIMULUS FILE
  // The lines are kept until the Q line gives the length of the case.
  function automatic int fields_of(byte command);
    case (command)
      "P": return 3;
      "F": return 11;
      "J", "W", "Y": return 5;
      "R", "X": return 4;
      "B", "S", "T": return 3;
      "N", "Q": return 2;
      default: return -1;
    endcase
  endfunction

  function automatic void stimulus_line(string text, int number);
    byte command;
    int modules;
    int events;
    split(text);
    if (tokens.size() == 0 || command_of(tokens[0]) == "#") return;
    command = command_of(tokens[0]);
    if (fields_of(command) < 0) begin
      // U, V and M need the upset and RAM hooks of the RTL testbench, which the netlist cannot take.
      tb_error($sformatf("stim line %0d: command '%s' is not supported on the netlist", number, tokens[0]));
      return;
    end
    if (tokens.size() != fields_of(command)) begin
      tb_error($sformatf("stim line %0d: '%s' takes %0d fields, found %0d", number, tokens[0],
                         fields_of(command) - 1, tokens.size() - 1));
      return;
    end
    bad_field = 1'b0;
    if (command == "P") begin
      modules = to_int(tokens[1], "n_modules", number);
      events = to_int(tokens[2], "events", number);
      if (!bad_field && (modules != int'(N_MODULES) || events != int'(EVENTS)))
        tb_error($sformatf("case is for N_MODULES %0d EVENTS %0d, the netlist has %0d %0d", modules, events,
                           N_MODULES, EVENTS));
      have_params = 1'b1;
      return;
    end
    if (!have_params) tb_error($sformatf("stim line %0d: the P line must come first", number));
    if (command == "Q") begin
      last_crossing = to_int(tokens[1], "crossing", number);
      have_end = 1'b1;
      return;
    end
    stim_text.push_back(text);
    stim_number.push_back(number);
  endfunction

  function automatic void read_stimulus();
    int file;
    int number;
    string text;
    file = $fopen(stim_path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open stimulus file '%s'", stim_path));
      return;
    end
    number = 0;
    while ($fgets(text, file) > 0) begin
      number++;
      stimulus_line(text, number);
    end
    $fclose(file);
    if (!have_params) tb_error("stimulus has no P line");
    if (!have_end) tb_error("stimulus has no Q line");
  endfunction

  // Cycle of a crossing and phase from the start of simulation, or -1.
  function automatic longint cycle_of(int line, int crossing, int phase);
    longint index;
    index = PREROLL_CYCLES + longint'(crossing) * PHASES + phase;
    if (phase < 0 || phase >= int'(PHASES)) begin
      tb_error($sformatf("stim line %0d: crossing %0d phase %0d out of range", line, crossing, phase));
      return -1;
    end
    if (index < RESET_CYCLES) begin
      tb_error($sformatf("stim line %0d: crossing %0d phase %0d is inside the initial reset", line, crossing, phase));
      return -1;
    end
    if (crossing > last_crossing) begin
      tb_error($sformatf("stim line %0d: crossing %0d is after the end of the case", line, crossing));
      return -1;
    end
    return index;
  endfunction

  // STROBE, BCR, RESET AND COMMANDS
  // The strobe of crossing k is driven in the last cycle of crossing k - 1,
  // as in the RTL testbench, so the expectation needs no change.
  function automatic void place_pattern(string text, int line);
    byte command;
    int crossing;
    int phase;
    int length;
    longint index;
    split(text);
    command = command_of(tokens[0]);
    if (!(command == "S" || command == "N" || command == "X")) return;
    bad_field = 1'b0;
    phase = 0;
    length = 0;
    crossing = to_int(tokens[1], "crossing", line);
    if (command != "N") phase = to_int(tokens[2], "phase", line);
    if (command == "X") length = to_int(tokens[3], "cycles", line);
    if (bad_field) return;
    index = cycle_of(line, crossing, phase);
    if (index < 0) return;
    if (command == "S") strobe_at[index] = 1'b1;
    else if (command == "N") strobe_at[index-1] = 1'b0;
    else for (longint reset = index; reset < index + length && reset < cycles; reset++) reset_at[reset] = 1'b1;
  endfunction

  // One link carries one word a cycle, and a set gap bit idles the cycle
  // before its word.
  function automatic void place_frame(string text, int line, longint start);
    byte command;
    int module_index;
    int gaps;
    int words;
    longint index;
    longint slot;
    logic [63:0] frame[FRAME_WORDS];
    command = command_of(tokens[0]);
    module_index = to_int(tokens[3], "module", line);
    gaps = 0;
    words = 1;
    if (command == "J") begin
      frame[0] = to_hex(tokens[4], "word", line);
    end else begin
      gaps = to_int(tokens[4], "gaps", line);
      for (int w = 0; w < int'(FRAME_WORDS); w++) frame[w] = to_hex(tokens[5+w], "word", line);
      words = FRAME_WORDS;
    end
    if (bad_field) return;
    if (module_index < 0 || module_index >= int'(N_MODULES) || gaps < 0 || gaps > 63) begin
      tb_error($sformatf("stim line %0d: module %0d or gaps %0d out of range", line, module_index, gaps));
      return;
    end
    index = start;
    for (int w = 0; w < words && index <= end_cycle; w++) begin
      if (command == "F" && gaps[w]) index++;
      slot = index * N_MODULES + module_index;
      if (index > end_cycle) begin
        tb_error($sformatf("stim line %0d: frame runs past the end of the case", line));
      end else begin
        if (link_valid[slot])
          tb_error($sformatf("stim line %0d: link %0d word %0d falls in the cycle of a word of line %0d", line,
                             module_index, w, link_line[slot]));
        link_valid[slot] = 1'b1;
        link_word[slot] = frame[w];
        link_line[slot] = line;
      end
      index++;
    end
    if (index > end_cycle + 1) tb_error($sformatf("stim line %0d: frame runs past the end of the case", line));
  endfunction

  // Y lines of one cycle keep their file order, so the last of them wins.
  function automatic void place_ready(int line, longint index);
    int percent;
    logic [31:0] value;
    int position;
    percent = to_int(tokens[3], "percent", line);
    value = to_seed(tokens[4], line);
    if (bad_field) return;
    if (percent < 0 || percent > 100) begin
      tb_error($sformatf("stim line %0d: percent %0d out of range", line, percent));
      return;
    end
    ready_start.push_back(index);
    ready_percent.push_back(percent);
    ready_seed.push_back(value);
    position = ready_start.size() - 1;
    while (position > 0 && ready_start[position-1] > index) begin
      ready_start[position] = ready_start[position-1];
      ready_percent[position] = ready_percent[position-1];
      ready_seed[position] = ready_seed[position-1];
      position--;
      ready_start[position] = index;
      ready_percent[position] = percent;
      ready_seed[position] = value;
    end
  endfunction

  function automatic void place_command(string text, int line);
    byte command;
    int crossing;
    int phase;
    longint index;
    logic [63:0] address;
    logic [63:0] data;
    split(text);
    command = command_of(tokens[0]);
    if (command == "S" || command == "N" || command == "X") return;
    bad_field = 1'b0;
    crossing = to_int(tokens[1], "crossing", line);
    phase = to_int(tokens[2], "phase", line);
    if (bad_field) return;
    index = cycle_of(line, crossing, phase);
    if (index < 0) return;
    case (command)
      "F", "J": place_frame(text, line, index);
      "W", "R": begin
        address = to_hex(tokens[3], "address", line);
        data = command == "W" ? to_hex(tokens[4], "data", line) : '0;
        apb_issued++;
        if (address > 64'hfff) tb_error($sformatf("stim line %0d: address out of range", line));
        else if (!bad_field) begin
          apb_start.push_back(index);
          apb_write.push_back(command == "W");
          apb_addr.push_back(address[11:0]);
          apb_wdata.push_back(data[31:0]);
        end
      end
      "B": bcr_at[index] = 1'b1;
      "T": l1a_at[index] = 1'b1;
      "Y": place_ready(line, index);
      default: tb_error($sformatf("stim line %0d: unhandled command", line));
    endcase
  endfunction

  function automatic void place_commands();
    cycles = PREROLL_CYCLES + longint'(last_crossing + 1) * PHASES;
    end_cycle = cycles - 1;
    strobe_at = new[cycles];
    bcr_at = new[cycles];
    reset_at = new[cycles];
    l1a_at = new[cycles];
    link_valid = new[cycles * N_MODULES];
    link_word = new[cycles * N_MODULES];
    link_line = new[cycles * N_MODULES];
    for (longint index = 0; index < RESET_CYCLES; index++) reset_at[index] = 1'b1;
    for (longint index = PREROLL_CYCLES - 1; index < cycles; index += PHASES) strobe_at[index] = 1'b1;
    for (int i = 0; i < stim_text.size(); i++) place_pattern(stim_text[i], stim_number[i]);
    apb_issued = 0;
    for (int i = 0; i < stim_text.size(); i++) place_command(stim_text[i], stim_number[i]);
  endfunction

  // EXPECTATION FILE
  // Icarus has no output arguments on functions, so the time goes to parsed_time.
  longint parsed_time;

  function automatic bit read_time(int first, int number);
    int crossing;
    int phase;
    parsed_time = 0;
    crossing = to_int(tokens[first], "crossing", number);
    phase = to_int(tokens[first+1], "phase", number);
    if (bad_field) return 0;
    if (phase < 0 || phase >= int'(PHASES) || crossing < -1 || crossing > last_crossing + int'(WATCHDOG_CROSSINGS)) begin
      tb_error($sformatf("expect line %0d: crossing %0d phase %0d out of range", number, crossing, phase));
      return 0;
    end
    parsed_time = longint'(crossing) * longint'(PHASES) + longint'(phase);
    return 1;
  endfunction

  function automatic void packet_line(int index, int number);
    int kind;
    logic [63:0] word;
    int length;
    kind = tokens.size() < 4 ? -1 : to_int(tokens[2], "f", number);
    if (bad_field || kind < 0 || kind > 2) begin
      tb_error($sformatf("expect line %0d: bad K line", number));
      return;
    end
    if (expect_kind[index] >= 0) begin
      tb_error($sformatf("expect line %0d: packet %0d expected twice", number, index));
      return;
    end
    length = tokens.size() - 3;
    if (kind != PACKET_CUT && (length < int'(MIN_PACKET_WORDS) || length > int'(MAX_PACKET_WORDS)))
      tb_error($sformatf("expect line %0d: a complete packet of %0d words", number, length));
    expect_offset[index] = expect_word.size();
    expect_length[index] = length;
    for (int w = 3; w < tokens.size(); w++) begin
      word = to_hex(tokens[w], "packet word", number);
      expect_word.push_back(word[31:0]);
    end
    expect_kind[index] = kind;
    expect_line[index] = number;
  endfunction

  function automatic void expect_line_of(string text, int number);
    byte command;
    int first;
    int value;
    longint index;
    logic [63:0] word;
    logic [63:0] mask;
    split(text);
    if (tokens.size() == 0 || command_of(tokens[0]) == "#") return;
    command = command_of(tokens[0]);
    if (tokens.size() < 2 || command == "?") begin
      tb_error($sformatf("expect line %0d: cannot parse '%s'", number, tokens[0]));
      return;
    end
    bad_field = 1'b0;
    first = to_int(tokens[1], "first field", number);
    if (bad_field) return;
    case (command)
      "K": begin
        if (first < 0 || first >= packet_slots) tb_error($sformatf("expect line %0d: packet %0d out of range", number, first));
        else packet_line(first, number);
      end
      "O": begin
        if (tokens.size() != 4 || first < 0 || first >= packet_slots || !read_time(2, number)) begin
          tb_error($sformatf("expect line %0d: bad O line", number));
        end else begin
          expect_first[first] = parsed_time;
          has_first[first] = 1'b1;
        end
      end
      "I", "H": begin
        value = -1;
        if (tokens.size() == 3) value = to_int(tokens[2], "level", number);
        if (tokens.size() != 3 || bad_field || value < 0 || value > 1 || first < 0 || first > last_crossing)
          tb_error($sformatf("expect line %0d: bad %s line", number, tokens[0]));
        else if (command == "I") expect_irq[first] = value;
        else expect_busy[first] = value;
      end
      "G": begin
        value = -1;
        index = 0;
        if (tokens.size() == 4 && read_time(1, number)) begin
          index = parsed_time;
          value = to_int(tokens[3], "cycles", number);
        end
        if (tokens.size() != 4 || bad_field || value < 0) begin
          tb_error($sformatf("expect line %0d: bad G line", number));
        end else if (index < 0 || index + value > longint'(window_at.size())) begin
          tb_error($sformatf("expect line %0d: window runs outside the case", number));
        end else begin
          windows++;
          for (longint t = index; t < index + value; t++) window_at[t] = 1'b1;
        end
      end
      "L": begin
        value = -1;
        index = 0;
        if (tokens.size() == 4 && read_time(1, number)) begin
          index = parsed_time;
          value = to_int(tokens[3], "level", number);
        end
        if (tokens.size() != 4 || bad_field || value < 0 || value > 1 || index < -longint'(PHASES) ||
            index >= longint'(last_crossing + 1) * longint'(PHASES))
          tb_error($sformatf("expect line %0d: bad L line", number));
        else if (irq_change_cycle.size() != 0 && index <= irq_change_cycle[irq_change_cycle.size()-1])
          tb_error($sformatf("expect line %0d: L lines out of cycle order", number));
        else begin
          irq_change_cycle.push_back(index);
          irq_change_level.push_back(value);
        end
      end
      "Z": begin
        if (tokens.size() != 2 || first < 0 || expect_total >= 0)
          tb_error($sformatf("expect line %0d: bad or second Z line", number));
        else expect_total = first;
      end
      "A": begin
        if (tokens.size() == 5) begin
          word = to_hex(tokens[2], "data", number);
          mask = to_hex(tokens[3], "mask", number);
          value = to_int(tokens[4], "err", number);
        end
        if (tokens.size() != 5 || bad_field) begin
          tb_error($sformatf("expect line %0d: bad A line", number));
        end else if (first < 0 || first >= apb_issued) begin
          tb_error($sformatf("A line for APB operation %0d, which is never issued", first));
        end else begin
          expect_apb_data[first] = word[31:0];
          expect_apb_mask[first] = mask[31:0];
          expect_apb_error[first] = value != 0;
        end
      end
      "E": begin
        if (tokens.size() != 4 || !read_time(2, number)) begin
          tb_error($sformatf("expect line %0d: bad E line", number));
        end else if (first < 0 || first >= apb_issued) begin
          tb_error($sformatf("E line for APB operation %0d, which is never issued", first));
        end else begin
          expect_apb_done[first] = parsed_time;
          expect_apb_timed[first] = 1'b1;
        end
      end
      "C": begin
        if (tokens.size() < 3) begin
          tb_error($sformatf("expect line %0d: C needs a total and operations", number));
        end else begin
          sum_total.push_back(first);
          sum_first.push_back(sum_operation.size());
          sum_count.push_back(tokens.size() - 2);
          for (int i = 2; i < tokens.size(); i++) sum_operation.push_back(to_int(tokens[i], "operation", number));
        end
      end
      default: tb_error($sformatf("expect line %0d: unknown command '%s'", number, tokens[0]));
    endcase
  endfunction

  // The lines are kept, and parsed once the K lines have given the number of packets.
  function automatic void read_expectation();
    int file;
    string text;
    int index;
    file = $fopen(expect_path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open expectation file '%s'", expect_path));
      return;
    end
    packet_slots = 0;
    while ($fgets(text, file) > 0) begin
      expect_text.push_back(text);
      split(text);
      if (tokens.size() >= 2 && tokens[0] == "K" && is_decimal(tokens[1])) begin
        index = tokens[1].atoi();
        if (index >= packet_slots) packet_slots = index + 1;
      end
    end
    $fclose(file);

    expect_kind = new[packet_slots];
    expect_line = new[packet_slots];
    expect_offset = new[packet_slots];
    expect_length = new[packet_slots];
    expect_first = new[packet_slots];
    has_first = new[packet_slots];
    expect_irq = new[last_crossing + 1];
    expect_busy = new[last_crossing + 1];
    window_at = new[cycles - PREROLL_CYCLES];
    expect_apb_data = new[apb_issued];
    expect_apb_mask = new[apb_issued];
    expect_apb_error = new[apb_issued];
    expect_apb_done = new[apb_issued];
    expect_apb_timed = new[apb_issued];
    apb_read_data = new[apb_issued];
    apb_read_done = new[apb_issued];
    for (int i = 0; i < packet_slots; i++) expect_kind[i] = -1;
    for (int k = 0; k <= last_crossing; k++) expect_irq[k] = -1;
    for (int k = 0; k <= last_crossing; k++) expect_busy[k] = -1;
    for (int i = 0; i < apb_issued; i++) expect_apb_error[i] = -1;
    expect_total = -1;
    for (int i = 0; i < expect_text.size(); i++) expect_line_of(expect_text[i], i + 1);
    for (int i = 0; i < packet_slots; i++)
      if (has_first[i] && expect_kind[i] < 0) tb_error($sformatf("O line for packet %0d, which has no K line", i));
    for (int i = 0; i < apb_issued; i++)
      if (!expect_apb_timed[i]) tb_error($sformatf("APB operation %0d has no E line", i));
  endfunction

  // LINK DRIVERS
  // Idle cycles carry random data so that a design reading data without
  // valid is caught.
  always @(posedge clk) begin
    longint slot;
    #1;
    for (int m = 0; m < int'(N_MODULES); m++) begin
      slot = cycle * N_MODULES + m;
      if (case_ready && cycle >= 0 && cycle < cycles && link_valid[slot]) begin
        mod_valid[m] <= 1'b1;
        mod_data[m]  <= link_word[slot];
      end else begin
        mod_valid[m] <= 1'b0;
        mod_data[m]  <= {$random(seed), $random(seed)};
      end
    end
  end

  // L1A AND READY
  // A Y line restarts the generator in its own cycle, and the generator then
  // steps once in every cycle before it decides. Seed 0 would stay 0 for
  // good, so it runs as 1.
  function automatic logic [31:0] xorshift32(logic [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  initial begin
    l1a = 1'b0;
    ro_ready = 1'b1;
    ready_next = 0;
    ready_active = 1'b0;
  end

  always @(posedge clk) begin
    #1;
    l1a <= case_ready && cycle >= 0 && cycle < cycles && l1a_at[cycle];
    while (case_ready && ready_next < ready_start.size() && ready_start[ready_next] <= cycle) begin
      ready_state = ready_seed[ready_next] == 0 ? 32'd1 : ready_seed[ready_next];
      ready_level = ready_percent[ready_next];
      ready_active = 1'b1;
      ready_next++;
    end
    if (ready_active) begin
      ready_state = xorshift32(ready_state);
      ro_ready <= (ready_state % 100) >= ready_level;
    end
  end

  // APB MASTER
  // Inputs change one time unit after the rising edge and the response is
  // sampled at the falling edge, so a combinational PREADY is seen in time.
  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($random(seed));
    paddr   = 12'($random(seed));
    pwdata  = $random(seed);
  endtask

  task automatic apb_access();
    int operation;
    longint setup;
    bit timed_out;
    bit done;

    // SETUP PHASE
    operation = apb_next;
    apb_next++;
    apb_busy = 1'b1;
    setup = cycle;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = apb_write[operation];
    paddr = apb_addr[operation];
    pwdata = apb_write[operation] ? apb_wdata[operation] : $random(seed);

    // ACCESS PHASE
    @(posedge clk);
    #1;
    penable = 1'b1;
    timed_out = 1'b0;
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (pready === 1'b1) begin
        done = 1'b1;
      end else if (cycle - setup >= longint'(APB_TIMEOUT_CYCLES)) begin
        timed_out = 1'b1;
        done = 1'b1;
      end else begin
        @(posedge clk);
        #1;
      end
    end

    res_index.push_back(operation);
    res_setup.push_back(setup);
    res_done.push_back(cycle);
    res_rdata.push_back(prdata);
    res_slverr.push_back(pslverr);
    res_timeout.push_back(timed_out);
    apb_busy = 1'b0;
  endtask

  initial begin
    apb_idle();
    apb_next = 0;
    apb_busy = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      if (!case_ready || apb_next >= apb_start.size() || apb_start[apb_next] > cycle) apb_idle();
      else apb_access();
    end
  end

  // APB RESULTS
  function automatic void check_result();
    int index;
    longint setup;
    longint done;
    logic [31:0] rdata;
    logic slverr;
    bit timed_out;
    bit in_reset;
    index = res_index.pop_front();
    setup = res_setup.pop_front();
    done = res_done.pop_front();
    rdata = res_rdata.pop_front();
    slverr = res_slverr.pop_front();
    timed_out = res_timeout.pop_front();
    in_reset = 1'b0;
    for (longint index_cycle = setup; index_cycle <= done; index_cycle++)
      if (reset_at[index_cycle]) in_reset = 1'b1;
    if (timed_out) begin
      mismatch($sformatf("APB operation %0d: no PREADY within %0d cycles", index, APB_TIMEOUT_CYCLES));
      aborted = 1'b1;
      return;
    end
    if (!in_reset && done - setup > longint'(APB_LIMIT_CYCLES))
      mismatch($sformatf("APB operation %0d took %0d cycles from its setup phase", index, done - setup));
    if (expect_apb_error[index] < 0) begin
      mismatch($sformatf("APB operation %0d has no A line", index));
      return;
    end
    apb_compared++;
    apb_read_data[index] = rdata;
    apb_read_done[index] = 1'b1;
    if (slverr !== 1'(expect_apb_error[index]))
      mismatch($sformatf("APB operation %0d: PSLVERR %b, expected %0d", index, slverr, expect_apb_error[index]));
    if ((rdata & expect_apb_mask[index]) !== expect_apb_data[index])
      mismatch($sformatf("APB operation %0d: PRDATA %08h, expected %08h under mask %08h", index, rdata,
                         expect_apb_data[index], expect_apb_mask[index]));
    if (setup != expected_setup(index)) begin
      apb_cycles_moved++;
    end else begin
      apb_cycles_compared++;
      if (done - longint'(PREROLL_CYCLES) != expect_apb_done[index])
        mismatch($sformatf("APB operation %0d: PREADY in cycle %0d, expected in cycle %0d (from crossing 0 phase 0)",
                           index, done - longint'(PREROLL_CYCLES), expect_apb_done[index]));
    end
  endfunction

  function automatic void check_apb();
    while (res_index.size() != 0) check_result();
  endfunction

  // The E lines hold only where the setup phase is the model's, so an access
  // that an earlier late one has pushed back is counted apart and not
  // reported again.
  function automatic longint expected_setup(int index);
    longint setup;
    longint free;
    setup = apb_start[index];
    if (index > 0) begin
      free = expect_apb_done[index-1] + longint'(PREROLL_CYCLES) + 1;
      if (free > setup) setup = free;
    end
    return setup;
  endfunction

  // RECEIVER
  // A word is taken in every cycle with o_ro_valid and i_ro_ready high,
  // reset cycles included, and a packet ends at o_ro_last or at a reset.
  logic [31:0] rx_words[$];
  longint rx_first;  // -1 while no word of the next packet is on the port
  bit rx_open;
  bit rx_chained;
  logic [23:0] rx_event;
  int unsigned packets_seen;
  int unsigned packets_cut;
  int unsigned packets_crc_bad;
  int unsigned events_chained;
  longint words_taken;

  logic [31:0] held_data;
  logic held_valid;
  logic held_last;
  logic held_ready;
  logic held_rst_n;

  initial begin
    rx_first   = -1;
    rx_open    = 1'b0;
    rx_chained = 1'b0;
    held_valid = 1'b0;
    held_rst_n = 1'b0;
  end

  function automatic longint crossing_of(longint index);
    longint phases;
    phases = longint'(PHASES);
    return index >= 0 ? index / phases : -((phases - 1 - index) / phases);
  endfunction

  function automatic longint phase_of(longint index);
    return index - crossing_of(index) * longint'(PHASES);
  endfunction

  function automatic string where(int index);
    return $sformatf("packet %0d (first word at crossing %0d phase %0d)", index,
                     crossing_of(rx_first - PREROLL_CYCLES), phase_of(rx_first - PREROLL_CYCLES));
  endfunction

  function automatic string show_seen();
    string text;
    text = "";
    for (int w = 0; w < rx_words.size(); w++) text = {text, $sformatf(" %08h", rx_words[w])};
    return text;
  endfunction

  function automatic string show_expected(int index);
    string text;
    text = "";
    for (int w = 0; w < expect_length[index]; w++) text = {text, $sformatf(" %08h", expect_word[expect_offset[index]+w])};
    return text;
  endfunction

  function automatic string kind_name(int kind);
    if (kind == PACKET_CRC_BAD) return "complete with a failing CRC";
    if (kind == PACKET_CRC_GOOD) return "complete with a good CRC";
    return "cut by reset";
  endfunction

  // CRC-32 of IEEE 802.3, each word most significant byte first, as
  // zlib.crc32 takes the byte string.
  function automatic logic [31:0] crc32(int count);
    logic [31:0] crc;
    logic [31:0] word;
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < count; w++) begin
      word = rx_words[w];
      for (int b = 3; b >= 0; b--) begin
        crc ^= 32'(word[8*b+:8]);
        for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic void compare(int index, int kind);
    bit differs;
    longint seen;
    if (index < packet_slots && has_first[index]) begin
      seen = rx_first - longint'(PREROLL_CYCLES);
      first_words_compared++;
      if (seen != expect_first[index])
        mismatch($sformatf("%s: first word on the port at crossing %0d phase %0d, expected crossing %0d phase %0d",
                           where(index), crossing_of(seen), phase_of(seen), crossing_of(expect_first[index]),
                           phase_of(expect_first[index])));
    end
    if (index >= packet_slots || expect_kind[index] < 0) begin
      mismatch($sformatf("%s is not expected:%s", where(index), show_seen()));
      return;
    end
    packets_compared++;
    if (expect_kind[index] != kind)
      mismatch($sformatf("%s is %s, expected %s by expect line %0d", where(index), kind_name(kind),
                         kind_name(expect_kind[index]), expect_line[index]));
    differs = rx_words.size() != expect_length[index];
    for (int w = 0; w < rx_words.size() && w < expect_length[index]; w++)
      if (rx_words[w] !== expect_word[expect_offset[index]+w]) differs = 1'b1;
    if (differs)
      mismatch($sformatf("%s differs from expect line %0d\n  expected%s\n  seen    %s", where(index),
                         expect_line[index], show_expected(index), show_seen()));
  endfunction

  // A word with a double-bit error in the store goes out as zero and may be
  // a header word, so the header checks apply only to a packet whose
  // trailer is its CRC-32, and the event number chain starts again after
  // any other.
  function automatic void close_complete();
    int index;
    int length;
    bit crc_good;
    logic [31:0] header0;
    logic [31:0] header1;
    logic [23:0] step;
    int miss;
    index = int'(packets_seen);
    length = rx_words.size();
    crc_good = length >= 2 && crc32(length - 1) === rx_words[length-1];
    crcs_checked++;
    packets_seen++;
    if (!crc_good) begin
      packets_crc_bad++;
      rx_chained = 1'b0;
    end else begin
      header0 = rx_words[0];
      header1 = rx_words[1];
      miss = int'(header1[19:12]);
      if (header0[31:24] !== MARKER)
        mismatch($sformatf("%s: header word 0 %08h has no marker", where(index), header0));
      if (length != int'(header1[8:3]) || length < int'(MIN_PACKET_WORDS) || length > int'(MAX_PACKET_WORDS))
        mismatch($sformatf("%s: %0d words with o_ro_last on the last, header word 1 %08h gives length %0d",
                           where(index), length, header1, header1[8:3]));
      if (rx_chained) begin
        step = header0[23:0] - rx_event;
        events_chained++;
        if (miss == int'(MISS_SATURATED) ? step < 24'd256 : step != 24'(1 + miss))
          mismatch($sformatf("%s: event number %06h after %06h with miss field %0d", where(index),
                             header0[23:0], rx_event, miss));
      end
      rx_chained = 1'b1;
      rx_event = header0[23:0];
    end
    compare(index, crc_good ? PACKET_CRC_GOOD : PACKET_CRC_BAD);
    rx_words.delete();
    rx_open = 1'b0;
    rx_first = -1;
  endfunction

  function automatic void close_cut();
    int index;
    index = int'(packets_seen);
    packets_seen++;
    packets_cut++;
    compare(index, PACKET_CUT);
    rx_words.delete();
    rx_open = 1'b0;
  endfunction

  function automatic void receive(longint index);
    // HOLD WHILE NOT READY
    // Reset low in the cycle before clears the output stage, so that cycle is exempt.
    if (held_valid === 1'b1 && held_ready !== 1'b1 && held_rst_n === 1'b1 &&
        (ro_valid !== 1'b1 || ro_data !== held_data || ro_last !== held_last))
      mismatch($sformatf("crossing %0d phase %0d: o_ro_valid %0b o_ro_data %08h o_ro_last %0b, held %0b %08h %0b without i_ro_ready",
                         crossing_of(index - PREROLL_CYCLES), phase_of(index - PREROLL_CYCLES), ro_valid, ro_data,
                         ro_last, held_valid, held_data, held_last));

    // FRAMING
    if (ro_valid === 1'b1 && rx_first < 0) rx_first = index;
    if (ro_valid === 1'b1 && ro_ready === 1'b1) begin
      rx_words.push_back(ro_data);
      words_taken++;
      rx_open = 1'b1;
      if (ro_last === 1'b1) begin
        close_complete();
      end else if (rx_words.size() >= RUNAWAY_WORDS) begin
        mismatch($sformatf("%s: %0d words without o_ro_last", where(int'(packets_seen)), rx_words.size()));
        close_complete();
      end
    end
    if (rst_n !== 1'b1) begin
      if (rx_open) close_cut();
      rx_first = -1;
      rx_chained = 1'b0;
    end

    held_data  = ro_data;
    held_valid = ro_valid;
    held_last  = ro_last;
    held_ready = ro_ready;
    held_rst_n = rst_n;
  endfunction

  // OUTPUTS AFTER A RESET EDGE
  // Every output is registered, so the first cycle with i_rst_n low still
  // shows the state from before. One mismatch is counted per reset.
  function automatic void check_reset_outputs(longint index);
    if (index == 0 || !reset_at[index-1]) begin
      reset_reported = 1'b0;
      return;
    end
    if (!reset_reported && (ro_valid !== 1'b0 || ro_last !== 1'b0 || ro_data !== '0 || busy !== 1'b0 ||
                            irq !== 1'b0 || pready !== 1'b0)) begin
      reset_reported = 1'b1;
      mismatch($sformatf("cycle %0d after a reset edge: o_ro_valid %b, o_ro_last %b, o_ro_data %08h, o_busy %b, o_irq %b, o_pready %b",
                         index - longint'(PREROLL_CYCLES), ro_valid, ro_last, ro_data, busy, irq, pready));
    end
  endfunction

  // INTERRUPT TRACE
  // From the first L line on, o_irq is compared in every cycle. One mismatch is counted per
  // run of differing cycles.
  int irq_next;
  int irq_expected;
  bit irq_differs;

  function automatic void check_irq_trace(longint index);
    if (irq_change_cycle.size() == 0 || index < irq_change_cycle[0]) return;
    if (irq_next < irq_change_cycle.size() && irq_change_cycle[irq_next] == index) begin
      irq_expected = irq_change_level[irq_next];
      irq_next++;
    end
    irq_cycles_compared++;
    if (irq === 1'(irq_expected)) begin
      irq_differs = 1'b0;
      return;
    end
    irq_cycles_differing++;
    if (!irq_differs)
      mismatch($sformatf("cycle %0d: o_irq %b, expected %0d from the L lines", index, irq, irq_expected));
    irq_differs = 1'b1;
  endfunction

  // ONE CYCLE OF CHECKS
  function automatic void check_cycle(longint index);
    int crossing;
    crossing = int'(index / PHASES);
    if (index % PHASES == 0) begin
      if (expect_irq[crossing] >= 0) begin
        levels_compared++;
        if (irq !== 1'(expect_irq[crossing]))
          mismatch($sformatf("crossing %0d: o_irq %b, expected %0d", crossing, irq, expect_irq[crossing]));
      end
      if (expect_busy[crossing] >= 0) begin
        levels_compared++;
        if (busy !== 1'(expect_busy[crossing]))
          mismatch($sformatf("crossing %0d: o_busy %b, expected %0d", crossing, busy, expect_busy[crossing]));
      end
    end
    if (window_at[index] && ro_ready === 1'b1) begin
      window_cycles++;
      if (ro_valid === 1'b1) window_words++;
    end
    check_apb();
  endfunction

  // END OF CASE
  task automatic finish_case();
    bit passed;
    bit complete;
    longint total;
    int operation;
    real percent;
    string ending;
    ending = "";
    if (!aborted) begin
      for (int i = int'(packets_seen); i < packet_slots; i++)
        if (expect_kind[i] >= 0) mismatch($sformatf("packet %0d of expect line %0d never seen", i, expect_line[i]));
      if (expect_total >= 0 && int'(packets_seen) != expect_total)
        mismatch($sformatf("%0d packets seen, expected %0d", packets_seen, expect_total));
      if (apb_busy || apb_next < apb_start.size())
        tb_error($sformatf("case ran past its end with %0d APB operation(s) outstanding",
                           apb_start.size() - apb_next + int'(apb_busy)));
      for (int i = 0; i < sum_total.size(); i++) begin
        total = 0;
        complete = 1'b1;
        for (int j = sum_first[i]; j < sum_first[i] + sum_count[i]; j++) begin
          operation = sum_operation[j];
          if (operation < 0 || operation >= apb_issued || !apb_read_done[operation]) complete = 1'b0;
          else total += apb_read_data[operation];
        end
        if (!complete) tb_error($sformatf("C line %0d names an APB operation without a result", i));
        else if (total != longint'(sum_total[i]))
          mismatch($sformatf("C line %0d: the reads add up to %0d, expected %0d", i, total, sum_total[i]));
      end
    end

    // FIGURES
    passed = mismatches == 0 && tb_errors == 0 && !aborted;
    if (windows != 0) begin
      percent = window_cycles == 0 ? 0.0 : 100.0 * real'(window_words) / real'(window_cycles);
      $display("UTILIZATION %0d/%0d %0.1f", window_words, window_cycles, percent);
      if (window_cycles == 0 || percent < UTILIZATION_TARGET) begin
        $display("TARGET utilization %0.1f%% is below %0.1f%%", percent, UTILIZATION_TARGET);
        passed = 1'b0;
      end
    end
    if (ram_instances != MACROS) begin
      $display("ERROR %0d RAM macro models in the netlist, expected %0d", ram_instances, MACROS);
      passed = 1'b0;
    end
    if (ram_unknown_edges != 0) begin
      $display("ERROR %0d macro edges with an unknown enable, write enable or address, first %s", ram_unknown_edges,
               ram_first_unknown);
      passed = 1'b0;
    end
    $display("NOTE receiver: %0d packets (%0d cut by reset, %0d with a failing CRC), %0d words, %0d event numbers chained",
             packets_seen, packets_cut, packets_crc_bad, words_taken, events_chained);
    $display("NOTE %0d APB completion cycles compared, %0d moved by an earlier access", apb_cycles_compared,
             apb_cycles_moved);
    if (irq_change_cycle.size() != 0)
      $display("NOTE o_irq compared in %0d cycles against %0d L lines, %0d cycles differ", irq_cycles_compared,
               irq_change_cycle.size(), irq_cycles_differing);
    if (aborted) ending = ", stopped early";
    $display("%s: %0d packets compared, %0d first-word cycles, %0d CRCs checked, %0d APB results, %0d levels, %0d mismatches, %0d testbench errors%s",
             passed ? "PASS" : "FAIL", packets_compared, first_words_compared, crcs_checked, apb_compared,
             levels_compared, mismatches, tb_errors, ending);
    if (passed) $finish;
    else $fatal(1, "case failed");
  endtask

  // WATCHDOG
  initial begin
    wait (case_ready);
    #((end_cycle + WATCHDOG_CROSSINGS * PHASES) * 10);
    $display("FAIL: cycle watchdog expired at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

  // MAIN SEQUENCE
  initial begin
    rst_n = 1'b0;
    bx_strobe = 1'b0;
    bcr = 1'b0;
    last_crossing = 0;
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("expect=%s", expect_path)) expect_path = "expect.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("NOTE case %s, seed %0d, N_MODULES %0d, EVENTS %0d", stim_path, seed, N_MODULES, EVENTS);

    read_stimulus();
    place_commands();
    read_expectation();
    if (tb_errors != 0) begin
      $display("FAIL: %0d error(s) reading the case", tb_errors);
      $fatal(1, "case files");
    end
    $display("NOTE %0d cycles, %0d APB operations, %0d packets expected", cycles, apb_issued, packet_slots);
    case_ready = 1'b1;

    // The flops take their start values at the first edge, and the macro
    // pins must be known from the second edge on.
    @(negedge clk);
    ram_armed = 1'b1;
    for (longint index = 1; index <= end_cycle && !aborted; index++) begin
      @(posedge clk);
      #1;
      rst_n = !reset_at[index];
      bx_strobe = strobe_at[index];
      bcr = bcr_at[index];

      @(negedge clk);
      receive(index);
      check_reset_outputs(index);
      check_irq_trace(index - longint'(PREROLL_CYCLES));
      if (index >= PREROLL_CYCLES) check_cycle(index - PREROLL_CYCLES);
      if (index % 500 == 499) begin
        $display("NOTE cycle %0d", index + 1);
        $fflush();
      end
    end
    @(posedge clk);
    #1;
    check_apb();
    finish_case();
  end

  // ASSERTIONS
  // The control outputs must be known in every cycle after the first, and
  // the data whenever o_ro_valid is high.
  always @(negedge clk) begin
    if (case_ready && cycle >= 1 && ^{ro_valid, ro_last, busy, irq, pready} === 1'bx)
      mismatch($sformatf("cycle %0d: o_ro_valid %b, o_ro_last %b, o_busy %b, o_irq %b, o_pready %b",
                         cycle - PREROLL_CYCLES, ro_valid, ro_last, busy, irq, pready));
    if (case_ready && cycle >= 1 && ro_valid === 1'b1 && ^ro_data === 1'bx)
      mismatch($sformatf("cycle %0d: o_ro_data %h while o_ro_valid is high", cycle - PREROLL_CYCLES, ro_data));
  end

endmodule
