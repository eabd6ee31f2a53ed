// Included in the body of each top-level testbench, which provides the grid constants, the
// case state and the hooks stim_fields, read_params and take_untimed.

  // STIMULUS FILE
  typedef struct {
    byte command;
    int crossing;
    int phase;
    int line;
    string tokens[$];
  } stim_line_t;

  stim_line_t stim_lines[$];

  function automatic bit read_int(string token, string what, int line, output int value);
    value = 0;
    if (!is_decimal(token)) begin
      tb_error($sformatf("line %0d: %s '%s' is not a decimal number", line, what, token));
      return 0;
    end
    value = token.atoi();
    return 1;
  endfunction

  function automatic bit read_hex(string token, string what, int line, output logic [63:0] value);
    if (!parse_hex(token, value)) begin
      tb_error($sformatf("line %0d: %s '%s' is not a hexadecimal number", line, what, token));
      return 0;
    end
    return 1;
  endfunction

  function automatic void read_stimulus();
    int file;
    int line_number;
    string text;
    string tokens[$];
    bit have_params;
    bit have_end;
    file = $fopen(stim_path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open stimulus file '%s'", stim_path));
      return;
    end
    line_number = 0;
    while ($fgets(text, file) > 0) begin
      stim_line_t entry;
      int arguments;
      line_number++;
      split_words(text, tokens);
      if (tokens.size() == 0 || tokens[0].getc(0) == "#") continue;
      if (tokens[0].len() != 1) begin
        tb_error($sformatf("stim line %0d: unknown command '%s'", line_number, tokens[0]));
        continue;
      end
      entry.command = tokens[0].getc(0);
      entry.line = line_number;
      entry.crossing = 0;
      entry.phase = 0;
      entry.tokens = tokens;
      arguments = stim_fields(entry.command);
      if (arguments < 0) begin
        tb_error($sformatf("stim line %0d: unknown command '%s'", line_number, tokens[0]));
        continue;
      end
      if (tokens.size() != arguments) begin
        tb_error($sformatf("stim line %0d: '%s' takes %0d fields, found %0d", line_number, tokens[0],
                           arguments - 1, tokens.size() - 1));
        continue;
      end
      if (entry.command == "P") begin
        if (read_params(tokens, line_number)) have_params = 1'b1;
        continue;
      end
      if (!have_params) tb_error($sformatf("stim line %0d: the P line must come first", line_number));
      if (take_untimed(entry)) continue;
      if (!read_int(tokens[1], "crossing", line_number, entry.crossing)) continue;
      if (entry.command == "Q") begin
        last_crossing = entry.crossing;
        have_end = 1'b1;
        continue;
      end
      if (entry.command != "N") begin
        if (!read_int(tokens[2], "phase", line_number, entry.phase)) continue;
        if (entry.phase < 0 || entry.phase >= int'(PHASES)) begin
          tb_error($sformatf("stim line %0d: phase %0d out of range", line_number, entry.phase));
          continue;
        end
      end
      stim_lines.push_back(entry);
    end
    $fclose(file);
    if (!have_params) tb_error("stimulus has no P line");
    if (!have_end) tb_error("stimulus has no Q line");
  endfunction

  function automatic bit cycle_of(stim_line_t entry, output longint index);
    index = PREROLL_CYCLES + longint'(entry.crossing) * PHASES + entry.phase;
    if (index < RESET_CYCLES) begin
      tb_error($sformatf("stim line %0d: crossing %0d phase %0d is inside the initial reset", entry.line,
                         entry.crossing, entry.phase));
      return 0;
    end
    if (entry.crossing > last_crossing) begin
      tb_error($sformatf("stim line %0d: crossing %0d is after the end of the case", entry.line,
                         entry.crossing));
      return 0;
    end
    return 1;
  endfunction

  // LINK AND APB COMMANDS
  function automatic void place_frame(stim_line_t entry, longint index);
    link_item_t item;
    int module_index;
    int gaps;
    int words;
    logic [63:0] value;
    bit good = 1'b1;
    good &= read_int(entry.tokens[3], "module", entry.line, module_index);
    if (good && (module_index < 0 || module_index >= int'(N_MODULES))) begin
      tb_error($sformatf("stim line %0d: module %0d out of range", entry.line, module_index));
      good = 1'b0;
    end
    item.raw = entry.command == "J";
    item.gaps = 0;
    item.start = index;
    item.line = entry.line;
    foreach (item.words[w]) item.words[w] = '0;
    if (item.raw) begin
      good &= read_hex(entry.tokens[4], "word", entry.line, value);
      item.words[0] = value;
      words = 1;
    end else begin
      good &= read_int(entry.tokens[4], "gaps", entry.line, gaps);
      if (good && (gaps < 0 || gaps > 63)) begin
        tb_error($sformatf("stim line %0d: gaps %0d out of range", entry.line, gaps));
        good = 1'b0;
      end
      item.gaps = gaps;
      for (int w = 0; w < int'(FRAME_WORDS); w++) begin
        good &= read_hex(entry.tokens[5+w], "word", entry.line, value);
        item.words[w] = value;
      end
      words = FRAME_WORDS + $countones(6'(gaps));
    end
    if (!good) return;
    if (item.start + words > end_cycle + 1)
      tb_error($sformatf("stim line %0d: frame runs past the end of the case", entry.line));
    schedule_link(module_index, item);
  endfunction

  function automatic void place_apb(stim_line_t entry, longint index);
    apb_op_t operation;
    logic [63:0] value;
    bit good = 1'b1;
    operation.write = entry.command == "W";
    operation.start = index;
    operation.index = apb_issued;
    operation.line = entry.line;
    good &= read_hex(entry.tokens[3], "address", entry.line, value);
    operation.addr = value[11:0];
    if (good && value > 64'hfff) begin
      tb_error($sformatf("stim line %0d: address out of range", entry.line));
      good = 1'b0;
    end
    operation.data = '0;
    if (operation.write) begin
      good &= read_hex(entry.tokens[4], "data", entry.line, value);
      operation.data = value[31:0];
    end
    apb_start_of[apb_issued] = index;
    apb_issued++;
    if (good) apb_queue.push_back(operation);
  endfunction

  // A AND C EXPECTATION LINES
  function automatic void read_apb_result(string tokens[$], int line_number, int index);
    int err;
    logic [63:0] value;
    logic [63:0] mask;
    bit good = 1'b1;
    if (tokens.size() != 5) begin
      tb_error($sformatf("expect line %0d: A takes 4 fields", line_number));
      return;
    end
    good &= read_hex(tokens[2], "data", line_number, value);
    good &= read_hex(tokens[3], "mask", line_number, mask);
    good &= read_int(tokens[4], "err", line_number, err);
    if (!good) return;
    expect_apb_data[index] = value[31:0];
    expect_apb_mask[index] = mask[31:0];
    expect_apb_error[index] = err != 0;
  endfunction

  function automatic void read_sum(string tokens[$], int line_number, int total);
    int operations[$];
    bit good = 1'b1;
    if (tokens.size() < 3) begin
      tb_error($sformatf("expect line %0d: C needs a total and operations", line_number));
      return;
    end
    for (int i = 2; i < tokens.size(); i++) begin
      int operation;
      good &= read_int(tokens[i], "operation", line_number, operation);
      operations.push_back(operation);
    end
    if (!good) return;
    sum_total.push_back(total);
    sum_operations.push_back(operations);
  endfunction

  // APB RESULTS
  function automatic void check_apb();
    while (apb_results.size() != 0) begin
      apb_result_t result = apb_results.pop_front();
      bit in_reset = 1'b0;
      for (longint index = result.setup; index <= result.done; index++)
        if (reset_at[index]) in_reset = 1'b1;
      if (result.timeout) begin
        mismatch($sformatf("APB operation %0d: no PREADY within %0d cycles", result.index,
                           APB_TIMEOUT_CYCLES));
        aborted = 1'b1;
        continue;
      end
      if (!in_reset && result.done - result.setup > longint'(APB_LIMIT_CYCLES))
        mismatch($sformatf("APB operation %0d took %0d cycles from its setup phase", result.index,
                           result.done - result.setup));
      if (!expect_apb_error.exists(result.index)) begin
        mismatch($sformatf("APB operation %0d has no A line", result.index));
        continue;
      end
      apb_compared++;
      apb_read_data[result.index] = result.rdata;
      if (result.slverr !== expect_apb_error[result.index])
        mismatch($sformatf("APB operation %0d: PSLVERR %0b, expected %0b", result.index, result.slverr,
                           expect_apb_error[result.index]));
      if ((result.rdata & expect_apb_mask[result.index]) !== expect_apb_data[result.index])
        mismatch($sformatf("APB operation %0d: PRDATA %08h, expected %08h under mask %08h",
                           result.index, result.rdata, expect_apb_data[result.index],
                           expect_apb_mask[result.index]));
      if (result.setup != expected_setup(result.index)) begin
        apb_cycles_moved++;
      end else begin
        longint seen = result.done - longint'(PREROLL_CYCLES);
        longint wanted = expect_apb_done[result.index];
        apb_cycles_compared++;
        if (seen != wanted)
          mismatch($sformatf("APB operation %0d: PREADY in crossing %0d phase %0d, expected in crossing %0d phase %0d",
                             result.index, crossing_of(seen), phase_of(seen), crossing_of(wanted),
                             phase_of(wanted)));
      end
    end
  endfunction

  // The E lines hold only where the setup phase is the model's, so an access that an earlier
  // late one has pushed back is counted apart and not reported again.
  function automatic longint expected_setup(int index);
    longint setup = apb_start_of[index];
    if (index > 0) begin
      longint free = expect_apb_done[index-1] + longint'(PREROLL_CYCLES) + 1;
      if (free > setup) setup = free;
    end
    return setup;
  endfunction

  function automatic void check_apb_end();
    if (apb_busy || apb_queue.size() != 0)
      tb_error($sformatf("case ran past its end with %0d APB operation(s) outstanding",
                         apb_queue.size() + int'(apb_busy)));
    foreach (expect_apb_error[i])
      if (i >= apb_issued) tb_error($sformatf("A line for APB operation %0d, which is never issued", i));
    foreach (expect_apb_done[i])
      if (i >= apb_issued) tb_error($sformatf("E line for APB operation %0d, which is never issued", i));
    foreach (sum_total[i]) begin
      longint total = 0;
      bit complete = 1'b1;
      foreach (sum_operations[i][j]) begin
        if (!apb_read_data.exists(sum_operations[i][j])) complete = 1'b0;
        else total += apb_read_data[sum_operations[i][j]];
      end
      if (!complete) tb_error($sformatf("C line %0d names an APB operation without a result", i));
      else if (total != longint'(sum_total[i]))
        mismatch($sformatf("C line %0d: the reads add up to %0d, expected %0d", i, total, sum_total[i]));
    end
  endfunction
