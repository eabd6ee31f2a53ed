// Icarus testbench that plays one top-level case on the netlist.
module vae_gate_case_tb #(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
);

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned PHASES = 9;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned PREROLL_CYCLES = RESET_CYCLES + 9;  // crossing 0 phase 0 is this cycle
  localparam int unsigned FRAME_WORDS = 6;
  localparam int unsigned APB_LIMIT_CYCLES = 36;  // access time limit of the specification
  localparam int unsigned APB_TIMEOUT_CYCLES = 64;
  localparam int unsigned MISMATCH_LIMIT = 20;
  localparam int unsigned SHOW_LIMIT = 40;

  localparam byte EXPECT_NONE = 0;
  localparam byte EXPECT_LANES = 1;
  localparam byte EXPECT_ZERO = 2;
  localparam byte EXPECT_SKIP = 3;

  localparam byte LANES_UNCHECKED = 0;
  localparam byte LANES_HOLD = 1;
  localparam byte LANES_ZERO = 2;

  // CLOCK AND DUT SIGNALS
  logic                         clk;
  logic                         rst_n;
  logic                         bx_strobe;
  logic                         bcr;
  logic [N_MODULES-1:0]         mod_valid;
  logic [N_MODULES-1:0][63:0]   mod_data;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [11:0]                  paddr;
  logic [31:0]                  pwdata;
  logic [31:0]                  prdata;
  logic                         pready;
  logic                         pslverr;
  logic [N_LANES-1:0][31:0]     lane_data;
  logic                         lane_strobe;
  logic                         irq;
  longint                       cycle;

  initial begin
    clk   = 1'b0;
    cycle = -1;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  vae_top #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bx_strobe  (bx_strobe),
      .i_bcr        (bcr),
      .i_mod_valid  (mod_valid),
      .i_mod_data   (mod_data),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_lane_data  (lane_data),
      .o_lane_strobe(lane_strobe),
      .o_irq        (irq)
  );

  // CASE STATE
  // Icarus has no unpacked structs or associative arrays, so the schedule is
  // kept in flat arrays indexed by cycle, crossing or APB operation. Icarus
  // also runs a loop on after a break or continue out of a block with its
  // own variables, so every loop here ends on its condition and a line is
  // dropped by a return from the function that handles it.
  string stim_path;
  string expect_path;
  int seed;
  int last_crossing;
  longint cycles;
  longint end_cycle;
  bit case_ready;

  string stim_text[$];
  int stim_number[$];
  string tokens[$];
  bit have_params;
  bit have_end;

  bit strobe_at[];
  bit bcr_at[];
  bit reset_at[];
  bit link_valid[];  // cycle * N_MODULES + module
  logic [63:0] link_word[];
  int link_line[];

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

  byte expect_kind[];
  logic [31:0] expect_lane[];
  int expect_irq[];
  int lane_phase_from[];
  bit relock_at[];
  int boundary_of[];
  int has_lanes_check[];  // crossings named by an O or K line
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
  int derived_lines;

  // RESULTS
  int unsigned crossings_compared;
  int unsigned relocks_compared;
  int unsigned words_compared;
  int unsigned apb_compared;
  int unsigned apb_cycles_compared;
  int unsigned apb_cycles_moved;
  int unsigned mismatches;
  int unsigned tb_errors;
  bit aborted;

  logic [N_LANES-1:0][31:0] held_lanes;
  logic [N_LANES-1:0][31:0] previous_lanes;
  byte lane_mode;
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

  function automatic int to_int(string token, string what, int line);
    string digits;
    int value;
    bit good;
    good = token.len() != 0;
    for (int i = 0; i < token.len(); i++)
      if (!(token[i] >= "0" && token[i] <= "9") && !(i == 0 && token[i] == "-" && token.len() > 1)) good = 1'b0;
    if (!good) begin
      tb_error($sformatf("line %0d: %s '%s' is not a decimal number", line, what, token));
      bad_field = 1'b1;
      return 0;
    end

    // Icarus reads a signed string as 0, so the sign is taken off first.
    if (token[0] != "-") return token.atoi();
    digits = token.substr(1, token.len() - 1);
    value = digits.atoi();
    return -value;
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
      "J": return 5;
      "W": return 5;
      "R": return 4;
      "B", "S": return 3;
      "N", "Q": return 2;
      "X": return 4;
      default: return -1;
    endcase
  endfunction

  function automatic void stimulus_line(string text, int number);
    byte command;
    int modules;
    int lanes;
    split(text);
    if (tokens.size() == 0 || command_of(tokens[0]) == "#") return;
    command = command_of(tokens[0]);
    if (fields_of(command) < 0) begin
      // U and V need the bind files of the RTL testbench, which the netlist cannot take.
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
      lanes = to_int(tokens[2], "n_lanes", number);
      if (!bad_field && (modules != int'(N_MODULES) || lanes != int'(N_LANES)))
        tb_error($sformatf("case is for N_MODULES %0d N_LANES %0d, the netlist has %0d %0d", modules, lanes,
                           N_MODULES, N_LANES));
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
      default: tb_error($sformatf("stim line %0d: unhandled command", line));
    endcase
  endfunction

  function automatic void place_commands();
    cycles = PREROLL_CYCLES + longint'(last_crossing + 1) * PHASES;
    end_cycle = cycles - 1;
    strobe_at = new[cycles];
    bcr_at = new[cycles];
    reset_at = new[cycles];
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
  // T, K, O and M lines carry figures that the RTL testbench derives from
  // the lane words. Every lane word is compared here in every cycle, so
  // those lines are checked for form and counted only.
  function automatic void derived_line(byte command, int crossing, int number);
    bit good;
    for (int i = 2; i < tokens.size(); i++) begin
      if (command == "T" && (i == 3 || i >= 8)) void'(to_hex(tokens[i], "field", number));
      else void'(to_int(tokens[i], "field", number));
    end
    case (command)
      "M": good = tokens.size() == 2 + N_MODULES;
      "O": good = tokens.size() <= 3;
      "K": good = tokens.size() == 3;
      default: good = tokens.size() >= 8 && tokens[4].atoi() + 8 == tokens.size();
    endcase
    if (!good) tb_error($sformatf("expect line %0d: bad %s line", number, tokens[0]));
    if (command == "O" || command == "K") has_lanes_check[crossing] = 1;
    derived_lines++;
  endfunction

  function automatic void expect_line(string text, int number);
    byte command;
    int crossing;
    int value;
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
    crossing = to_int(tokens[1], "first field", number);
    if (bad_field) return;
    if (command != "A" && command != "C" && command != "E" && (crossing < 0 || crossing > last_crossing)) begin
      tb_error($sformatf("expect line %0d: crossing %0d outside the case", number, crossing));
      return;
    end
    case (command)
      "L", "Z", "D": begin
        if (expect_kind[crossing] != EXPECT_NONE)
          tb_error($sformatf("expect line %0d: crossing %0d expected twice", number, crossing));
        if (command == "L" && tokens.size() != 2 + N_LANES) begin
          tb_error($sformatf("expect line %0d: L needs %0d lane words", number, N_LANES));
        end else if (command == "L") begin
          expect_kind[crossing] = EXPECT_LANES;
          for (int n = 0; n < int'(N_LANES); n++)
            expect_lane[crossing*N_LANES+n] = 32'(to_hex(tokens[2+n], "lane word", number));
        end else begin
          expect_kind[crossing] = command == "Z" ? EXPECT_ZERO : EXPECT_SKIP;
        end
      end
      "G", "R", "I": begin
        value = -1;
        if (tokens.size() == 3) value = to_int(tokens[2], "field", number);
        if (tokens.size() != 3 || bad_field || value < 0 || value >= (command == "I" ? 2 : int'(PHASES)))
          tb_error($sformatf("expect line %0d: bad %s line", number, tokens[0]));
        else if (command == "G") lane_phase_from[crossing] = value;
        else if (command == "R") relock_at[crossing*PHASES+value] = 1'b1;
        else expect_irq[crossing] = value;
      end
      "A": begin
        if (tokens.size() == 5) begin
          word = to_hex(tokens[2], "data", number);
          mask = to_hex(tokens[3], "mask", number);
          value = to_int(tokens[4], "err", number);
        end
        if (tokens.size() != 5 || bad_field) begin
          tb_error($sformatf("expect line %0d: bad A line", number));
        end else if (crossing < 0 || crossing >= apb_issued) begin
          tb_error($sformatf("A line for APB operation %0d, which is never issued", crossing));
        end else begin
          expect_apb_data[crossing] = word[31:0];
          expect_apb_mask[crossing] = mask[31:0];
          expect_apb_error[crossing] = value != 0;
        end
      end
      "E": begin
        if (tokens.size() == 4) begin
          value = to_int(tokens[2], "crossing", number);
          word = 64'(to_int(tokens[3], "phase", number));
        end
        if (tokens.size() != 4 || bad_field || word >= PHASES) begin
          tb_error($sformatf("expect line %0d: bad E line", number));
        end else if (crossing < 0 || crossing >= apb_issued) begin
          tb_error($sformatf("E line for APB operation %0d, which is never issued", crossing));
        end else begin
          expect_apb_done[crossing] = longint'(value) * longint'(PHASES) + longint'(word);
          expect_apb_timed[crossing] = 1'b1;
        end
      end
      "C": begin
        if (tokens.size() < 3) begin
          tb_error($sformatf("expect line %0d: C needs a total and operations", number));
        end else begin
          sum_total.push_back(crossing);
          sum_first.push_back(sum_operation.size());
          sum_count.push_back(tokens.size() - 2);
          for (int i = 2; i < tokens.size(); i++) sum_operation.push_back(to_int(tokens[i], "operation", number));
        end
      end
      "M", "O", "K", "T": derived_line(command, crossing, number);
      default: tb_error($sformatf("expect line %0d: unknown command '%s'", number, tokens[0]));
    endcase
  endfunction

  function automatic void read_expectation();
    int file;
    int number;
    string text;
    expect_kind = new[last_crossing + 1];
    expect_lane = new[(last_crossing + 1) * N_LANES];
    expect_irq = new[last_crossing + 1];
    lane_phase_from = new[last_crossing + 1];
    has_lanes_check = new[last_crossing + 1];
    relock_at = new[(last_crossing + 1) * PHASES];
    boundary_of = new[(last_crossing + 1) * PHASES];
    expect_apb_data = new[apb_issued];
    expect_apb_mask = new[apb_issued];
    expect_apb_error = new[apb_issued];
    expect_apb_done = new[apb_issued];
    expect_apb_timed = new[apb_issued];
    apb_read_data = new[apb_issued];
    apb_read_done = new[apb_issued];
    for (int k = 0; k <= last_crossing; k++) expect_irq[k] = -1;
    for (int k = 0; k <= last_crossing; k++) lane_phase_from[k] = -1;
    for (int i = 0; i < apb_issued; i++) expect_apb_error[i] = -1;
    file = $fopen(expect_path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open expectation file '%s'", expect_path));
      return;
    end
    number = 0;
    while ($fgets(text, file) > 0) begin
      number++;
      expect_line(text, number);
    end
    $fclose(file);
    for (int k = 0; k <= last_crossing; k++)
      if (has_lanes_check[k] != 0 && expect_kind[k] != EXPECT_LANES)
        tb_error($sformatf("O or K line for crossing %0d, which has no L line", k));
    for (int i = 0; i < apb_issued; i++)
      if (!expect_apb_timed[i]) tb_error($sformatf("APB operation %0d has no E line", i));
    place_boundaries();
  endfunction

  // Each L, Z or D line starts its mode at the lane phase of its crossing,
  // and the mode lasts until the next boundary, relock or reset.
  function automatic void place_boundaries();
    int phase;
    bit relock;
    phase = 0;
    for (int i = 0; i < boundary_of.size(); i++) boundary_of[i] = -1;
    for (int k = 0; k <= last_crossing; k++) begin
      relock = 1'b0;
      if (lane_phase_from[k] >= 0) phase = lane_phase_from[k];
      for (int p = 0; p < int'(PHASES); p++) if (relock_at[k*PHASES+p]) relock = 1'b1;
      if (expect_kind[k] == EXPECT_NONE) begin
        if (!relock) tb_error($sformatf("crossing %0d has no expectation", k));
      end else begin
        if (relock_at[k*PHASES+phase])
          tb_error($sformatf("crossing %0d: a lane boundary and a relock in the same cycle", k));
        boundary_of[k*PHASES+phase] = k;
      end
    end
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

  // LANE CHECKS
  // Every differing word counts, and one line per crossing shows them all.
  function automatic void compare_words(int crossing, int phase, logic [N_LANES-1:0][31:0] wanted);
    string expected_text;
    string seen_text;
    int differing;
    expected_text = "";
    seen_text = "";
    differing = 0;
    for (int n = 0; n < int'(N_LANES); n++) begin
      expected_text = {expected_text, $sformatf(" %08h", wanted[n])};
      seen_text = {seen_text, $sformatf(" %08h", lane_data[n])};
      if (lane_data[n] !== wanted[n]) differing++;
    end
    if (differing == 0) return;
    mismatches += differing - 1;
    mismatch($sformatf("crossing %0d phase %0d: %0d lane word(s) differ\n  expected%s\n  seen    %s", crossing,
                       phase, differing, expected_text, seen_text));
  endfunction

  function automatic void check_lanes(int crossing);
    logic [N_LANES-1:0][31:0] wanted;
    crossings_compared++;
    words_compared += N_LANES;
    if (lane_strobe !== 1'b1)
      mismatch($sformatf("crossing %0d: lane strobe %b at phase 0, expected 1", crossing, lane_strobe));
    for (int n = 0; n < int'(N_LANES); n++) wanted[n] = expect_lane[crossing*N_LANES+n];
    compare_words(crossing, 0, wanted);
  endfunction

  function automatic void check_zero(int crossing, int phase, bit boundary);
    if (boundary) begin
      crossings_compared++;
      words_compared += N_LANES;
    end
    if (lane_strobe !== 1'b0)
      mismatch($sformatf("crossing %0d phase %0d: lane strobe %b where none is expected", crossing, phase,
                         lane_strobe));
    compare_words(crossing, phase, '0);
  endfunction

  function automatic void check_hold(int crossing, int phase);
    if (lane_strobe !== 1'b0)
      mismatch($sformatf("crossing %0d: lane strobe %b in phase %0d", crossing, lane_strobe, phase));
    if (lane_data !== held_lanes)
      mismatch($sformatf("crossing %0d: lane words change in phase %0d\n  held %h\n  seen %h", crossing, phase,
                         held_lanes, lane_data));
  endfunction

  // OUTPUTS AFTER A RESET EDGE
  // Every output is registered, so the first cycle with i_rst_n low still
  // shows the state from before. One mismatch is counted per reset.
  function automatic void check_reset_outputs(longint index);
    if (index == 0 || !reset_at[index-1]) begin
      reset_reported = 1'b0;
      return;
    end
    lane_mode = LANES_ZERO;
    if (!reset_reported && (pready !== 1'b0 || lane_strobe !== 1'b0 || lane_data !== '0 || irq !== 1'b0)) begin
      reset_reported = 1'b1;
      mismatch($sformatf("cycle %0d after a reset edge: o_pready %b, o_lane_strobe %b, o_irq %b, lanes %h",
                         index - longint'(PREROLL_CYCLES), pready, lane_strobe, irq, lane_data));
    end
  endfunction

  // ONE CYCLE OF CHECKS
  function automatic void check_cycle(longint index);
    int crossing;
    int phase;
    int k;
    crossing = int'(index / PHASES);
    phase = int'(index % PHASES);
    if (phase == 0 && expect_irq[crossing] >= 0 && irq !== 1'(expect_irq[crossing]))
      mismatch($sformatf("crossing %0d: o_irq %b, expected %0d", crossing, irq, expect_irq[crossing]));

    // The lanes keep the words of a crossing cut short by a relock for one
    // more cycle and read zero from then until the next boundary.
    if (relock_at[index]) begin
      relocks_compared++;
      if (lane_strobe !== 1'b0)
        mismatch($sformatf("relock at crossing %0d phase %0d: lane strobe %b", crossing, phase, lane_strobe));
      if (lane_data !== previous_lanes)
        mismatch($sformatf("relock at crossing %0d phase %0d: lane words change", crossing, phase));
      lane_mode = LANES_ZERO;
    end else if (boundary_of[index] >= 0) begin
      k = boundary_of[index];
      case (expect_kind[k])
        EXPECT_LANES: begin
          check_lanes(k);
          held_lanes = lane_data;
          lane_mode  = LANES_HOLD;
        end
        EXPECT_ZERO: begin
          check_zero(k, phase, 1'b1);
          lane_mode = LANES_ZERO;
        end
        default: lane_mode = LANES_UNCHECKED;
      endcase
    end else if (lane_mode == LANES_HOLD) begin
      check_hold(crossing, phase);
    end else if (lane_mode == LANES_ZERO) begin
      check_zero(crossing, phase, 1'b0);
    end
    check_apb();
  endfunction

  // END OF CASE
  task automatic finish_case();
    bit passed;
    bit complete;
    longint total;
    int operation;
    string ending;
    ending = "";
    if (!aborted) begin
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
    if (relocks_compared != 0) $display("NOTE %0d relock boundaries checked", relocks_compared);
    $display("NOTE %0d APB completion cycles compared, %0d moved by an earlier access", apb_cycles_compared,
             apb_cycles_moved);
    if (derived_lines != 0)
      $display("NOTE %0d T, K, O and M lines are covered by the lane word comparison", derived_lines);

    passed = mismatches == 0 && tb_errors == 0 && !aborted;
    if (aborted) ending = ", stopped early";
    $display("%s: %0d crossings compared, %0d words compared, %0d APB results, %0d mismatches, %0d testbench errors%s",
             passed ? "PASS" : "FAIL", crossings_compared, words_compared, apb_compared, mismatches, tb_errors,
             ending);
    if (passed) $finish;
    else $fatal(1, "case failed");
  endtask

  // WATCHDOG
  initial begin
    wait (case_ready);
    #((end_cycle + 200) * 10);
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
    $display("NOTE case %s, seed %0d, N_MODULES %0d, N_LANES %0d", stim_path, seed, N_MODULES, N_LANES);

    read_stimulus();
    place_commands();
    read_expectation();
    if (tb_errors != 0) begin
      $display("FAIL: %0d error(s) reading the case", tb_errors);
      $fatal(1, "case files");
    end
    $display("NOTE %0d cycles, %0d APB operations", cycles, apb_issued);
    case_ready = 1'b1;

    for (longint index = 0; index <= end_cycle && !aborted; index++) begin
      @(posedge clk);
      #1;
      rst_n = !reset_at[index];
      bx_strobe = strobe_at[index];
      bcr = bcr_at[index];

      @(negedge clk);
      check_reset_outputs(index);
      if (index >= PREROLL_CYCLES) check_cycle(index - PREROLL_CYCLES);
      previous_lanes = lane_data;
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
  // The control outputs must be known in every cycle after the initial reset.
  always @(negedge clk)
    if (case_ready && cycle >= RESET_CYCLES && ^{lane_strobe, irq, pready} === 1'bx)
      mismatch($sformatf("cycle %0d: o_lane_strobe %b, o_irq %b, o_pready %b", cycle - PREROLL_CYCLES,
                         lane_strobe, irq, pready));

endmodule
