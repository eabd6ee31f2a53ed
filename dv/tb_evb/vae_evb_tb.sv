// Event buffer testbench that plays one case and checks the stream, registers and outputs.
module vae_evb_tb
  import vae_tb_pkg::*;
  import vae_evb_tb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS    = 32
);

  timeunit 1ns; timeprecision 100ps;

  localparam real UTILIZATION_TARGET = 95.0;
  localparam int unsigned RING_MACROS = 3 * N_MODULES;
  localparam int unsigned RING_WORDS = RING_ROWS * RING_SUBROWS;
  localparam int unsigned STORE_WORDS = STORE_SLOT_ROWS * EVENTS;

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

  // BUS-FUNCTIONAL MODELS
  for (genvar m = 0; m < N_MODULES; m++) begin : g_link
    vae_link_bfm #(
        .MODULE(m)
    ) u_link (
        .i_clk  (clk),
        .i_cycle(cycle),
        .o_valid(mod_valid[m]),
        .o_data (mod_data[m])
    );
  end

  vae_apb_bfm u_apb (
      .i_clk    (clk),
      .i_cycle  (cycle),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  vae_evb_trigger_bfm u_trigger (
      .i_clk     (clk),
      .i_cycle   (cycle),
      .o_l1a     (l1a),
      .o_ro_ready(ro_ready)
  );

  vae_evb_rx u_rx (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cycle   (cycle),
      .i_ro_data (ro_data),
      .i_ro_valid(ro_valid),
      .i_ro_last (ro_last),
      .i_ro_ready(ro_ready)
  );

  vae_evb_tb_ram #(
      .N_MODULES(N_MODULES),
      .EVENTS   (EVENTS)
  ) u_ram ();

  vae_evb_tb_cover #(
      .N_MODULES(N_MODULES)
  ) u_cover (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bx_strobe(bx_strobe),
      .i_l1a      (l1a),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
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
  string stim_path;
  string expect_path;
  int unsigned seed;
  int last_crossing;
  longint end_cycle;

  bit strobe_at[];  // per cycle from the start of simulation
  bit bcr_at[];
  bit reset_at[];
  bit window_at[];  // G lines, per cycle from crossing 0 phase 0
  int upset_at[longint];
  ram_flip_t flip_at[longint][$];
  bit uses_upset;
  bit uses_ram;

  int expect_irq[int];  // by crossing
  int irq_change_at[longint];  // L lines, cycle from crossing 0 phase 0
  longint irq_trace_first;
  longint irq_trace_last;
  int expect_busy[int];
  logic [31:0] expect_apb_data[int];
  logic [31:0] expect_apb_mask[int];
  logic expect_apb_error[int];
  longint expect_apb_done[int];  // E lines, cycle from crossing 0 phase 0
  int expect_total;  // Z line, -1 without
  int sum_total[$];
  int sum_operations[$][$];
  logic [31:0] apb_read_data[int];
  longint apb_start_of[int];
  int apb_issued;
  int windows;

  // RESULTS
  int unsigned apb_compared;
  int unsigned apb_cycles_compared;
  int unsigned apb_cycles_moved;
  int unsigned levels_compared;
  longint irq_cycles_compared;
  longint irq_cycles_differing;
  int unsigned upsets_done;
  longint window_cycles;
  longint window_words;

  `include "vae_tb_case.svh"

  // CASE-FILE HOOKS
  function automatic int stim_fields(byte command);
    case (command)
      "P": return 3;
      "F": return 11;
      "J", "W": return 5;
      "R", "X": return 4;
      "B", "S", "U", "T": return 3;
      "N", "Q", "M": return 2;
      "Y": return 5;
      "V": return 7;
      default: return -1;
    endcase
  endfunction

  function automatic bit read_params(string tokens[$], int line_number);
    int modules;
    int events;
    if (!read_int(tokens[1], "n_modules", line_number, modules)) return 0;
    if (!read_int(tokens[2], "events", line_number, events)) return 0;
    if (modules != int'(N_MODULES) || events != int'(EVENTS))
      tb_error($sformatf("case is for N_MODULES %0d EVENTS %0d, testbench built for %0d %0d",
                         modules, events, N_MODULES, EVENTS));
    return 1;
  endfunction

  // The M line has no time, so it is taken here and never placed.
  function automatic bit take_untimed(stim_line_t entry);
    if (entry.command != "M") return 0;
    if (read_seed(entry.tokens[1], entry.line, ram_fill_seed)) begin
      ram_fill = 1'b1;
      uses_ram = 1'b1;
    end
    return 1;
  endfunction

  // STROBE, BCR AND RESET PATTERN
  // The design samples the strobe pin, so the strobe of crossing k is driven in the last
  // cycle of crossing k - 1, and the grid stays at nine cycles.
  function automatic void build_pattern();
    longint cycles = PREROLL_CYCLES + longint'(last_crossing + 1) * PHASES;
    strobe_at = new[cycles];
    bcr_at = new[cycles];
    reset_at = new[cycles];
    window_at = new[cycles - PREROLL_CYCLES];
    for (longint index = 0; index < RESET_CYCLES; index++) reset_at[index] = 1'b1;
    for (longint index = PREROLL_CYCLES - 1; index < cycles; index += PHASES) strobe_at[index] = 1'b1;
    foreach (stim_lines[i]) begin
      stim_line_t entry = stim_lines[i];
      longint index;
      if (!(entry.command inside {"S", "N", "X"}) || !cycle_of(entry, index)) continue;
      case (entry.command)
        "S": strobe_at[index] = 1'b1;
        "N": strobe_at[index-1] = 1'b0;
        default: begin
          int length;
          if (!read_int(entry.tokens[3], "cycles", entry.line, length)) continue;
          for (longint reset = index; reset < index + length && reset < cycles; reset++) reset_at[reset] = 1'b1;
        end
      endcase
    end
    end_cycle = cycles - 1;
  endfunction

  // PLACE COMMANDS
  // Generator seeds run up to 2^32 - 1, past the range of atoi.
  function automatic bit read_seed(string token, int line, output int unsigned value);
    longint unsigned total = 0;
    value = 0;
    if (token.len() == 0 || token.len() > 10) begin
      tb_error($sformatf("stim line %0d: seed '%s' is not a 32-bit number", line, token));
      return 0;
    end
    for (int i = 0; i < token.len(); i++) begin
      byte character = token.getc(i);
      if (character < "0" || character > "9") begin
        tb_error($sformatf("stim line %0d: seed '%s' is not a 32-bit number", line, token));
        return 0;
      end
      total = total * 10 + longint'(character - "0");
    end
    if (total > 64'hFFFF_FFFF) begin
      tb_error($sformatf("stim line %0d: seed '%s' is not a 32-bit number", line, token));
      return 0;
    end
    value = 32'(total);
    return 1;
  endfunction

  // Y lines of one cycle keep their file order, so the last of them wins.
  function automatic void place_ready(stim_line_t entry, longint index);
    ready_plan_t plan;
    int percent;
    int position;
    if (!read_int(entry.tokens[3], "percent", entry.line, percent)) return;
    if (!read_seed(entry.tokens[4], entry.line, plan.seed)) return;
    if (percent < 0 || percent > 100) begin
      tb_error($sformatf("stim line %0d: percent %0d out of range", entry.line, percent));
      return;
    end
    plan.start = index;
    plan.percent = percent;
    position = ready_plan.size();
    while (position > 0 && ready_plan[position-1].start > index) position--;
    ready_plan.insert(position, plan);
  endfunction

  function automatic void place_ram_flip(stim_line_t entry, longint index);
    ram_flip_t flip;
    int limit;
    bit good = 1'b1;
    if (!(entry.tokens[3] inside {"R", "S"})) begin
      tb_error($sformatf("stim line %0d: RAM '%s' is neither R nor S", entry.line, entry.tokens[3]));
      return;
    end
    flip.store = entry.tokens[3] == "S";
    good &= read_int(entry.tokens[4], "macro", entry.line, flip.macro);
    good &= read_int(entry.tokens[5], "address", entry.line, flip.addr);
    good &= read_int(entry.tokens[6], "bit", entry.line, flip.bit_index);
    flip.line = entry.line;
    limit = flip.store ? int'(STORE_WORDS) : int'(RING_WORDS);
    if (good && (flip.macro < 0 || flip.macro >= int'(flip.store ? STORE_ROW_WORDS : RING_MACROS) ||
                 flip.addr < 0 || flip.addr >= limit || flip.bit_index < 0 ||
                 flip.bit_index >= int'(CODE_BITS))) begin
      tb_error($sformatf("stim line %0d: RAM flip out of range", entry.line));
      good = 1'b0;
    end
    uses_ram = 1'b1;
    if (good) flip_at[index].push_back(flip);
  endfunction

  function automatic void place_commands();
    apb_issued = 0;
    foreach (stim_lines[i]) begin
      stim_line_t entry = stim_lines[i];
      longint index;
      if (entry.command inside {"S", "N", "X"}) continue;
      if (!cycle_of(entry, index)) continue;
      case (entry.command)
        "F", "J": place_frame(entry, index);
        "W", "R": place_apb(entry, index);
        "B": bcr_at[index] = 1'b1;
        "T": l1a_at[index] = 1'b1;
        "Y": place_ready(entry, index);
        "V": place_ram_flip(entry, index);
        "U": begin
          uses_upset = 1'b1;
          if (upset_at.exists(index)) upset_at[index]++;
          else upset_at[index] = 1;
        end
        default: tb_error($sformatf("stim line %0d: unhandled command", entry.line));
      endcase
    end
  endfunction

  // EXPECTATION FILE
  function automatic void read_packet(string tokens[$], int line_number, int index);
    int kind;
    logic [63:0] value;
    if (tokens.size() < 4 || !read_int(tokens[2], "f", line_number, kind) || kind < 0 || kind > 2) begin
      tb_error($sformatf("expect line %0d: bad K line", line_number));
      return;
    end
    if (expect_kind.exists(index)) begin
      tb_error($sformatf("expect line %0d: packet %0d expected twice", line_number, index));
      return;
    end
    if (kind != int'(PACKET_CUT) && (tokens.size() - 3 < int'(MIN_PACKET_WORDS) ||
                                     tokens.size() - 3 > int'(MAX_PACKET_WORDS)))
      tb_error($sformatf("expect line %0d: a complete packet of %0d words", line_number, tokens.size() - 3));
    for (int w = 3; w < tokens.size(); w++) begin
      if (!read_hex(tokens[w], "packet word", line_number, value)) return;
      expect_words[index].push_back(value[31:0]);
    end
    expect_kind[index] = kind;
    expect_line[index] = line_number;
  endfunction

  function automatic bit read_time(string tokens[$], int first, int line_number, output longint index);
    int crossing;
    int phase;
    index = 0;
    if (!read_int(tokens[first], "crossing", line_number, crossing) ||
        !read_int(tokens[first+1], "phase", line_number, phase))
      return 0;
    if (phase < 0 || phase >= int'(PHASES) || crossing < -1 || crossing > last_crossing + int'(WATCHDOG_CROSSINGS)) begin
      tb_error($sformatf("expect line %0d: crossing %0d phase %0d out of range", line_number, crossing, phase));
      return 0;
    end
    index = longint'(crossing) * longint'(PHASES) + longint'(phase);
    return 1;
  endfunction

  function automatic void read_expectation();
    int file;
    int line_number;
    string text;
    string tokens[$];
    expect_total = -1;
    file = $fopen(expect_path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open expectation file '%s'", expect_path));
      return;
    end
    line_number = 0;
    while ($fgets(text, file) > 0) begin
      int first;
      longint index;
      line_number++;
      split_words(text, tokens);
      if (tokens.size() == 0 || tokens[0].getc(0) == "#") continue;
      if (tokens.size() < 2 || tokens[0].len() != 1) begin
        tb_error($sformatf("expect line %0d: cannot parse '%s'", line_number, tokens[0]));
        continue;
      end
      if (!read_int(tokens[1], "first field", line_number, first)) continue;
      case (tokens[0])
        "K": read_packet(tokens, line_number, first);
        "O": begin
          if (tokens.size() != 4 || !read_time(tokens, 2, line_number, index)) begin
            tb_error($sformatf("expect line %0d: bad O line", line_number));
            continue;
          end
          expect_first[first] = index;
        end
        "I", "H": begin
          int level;
          if (tokens.size() != 3 || !read_int(tokens[2], "level", line_number, level) || level < 0 ||
              level > 1 || first < 0 || first > last_crossing) begin
            tb_error($sformatf("expect line %0d: bad %s line", line_number, tokens[0]));
            continue;
          end
          if (tokens[0] == "I") expect_irq[first] = level;
          else expect_busy[first] = level;
        end
        "G": begin
          int length;
          if (tokens.size() != 4 || !read_time(tokens, 1, line_number, index) ||
              !read_int(tokens[3], "cycles", line_number, length) || length < 0) begin
            tb_error($sformatf("expect line %0d: bad G line", line_number));
            continue;
          end
          windows++;
          for (longint t = index; t < index + length; t++) begin
            if (t < 0 || t >= window_at.size()) begin
              tb_error($sformatf("expect line %0d: window runs outside the case", line_number));
              break;
            end
            window_at[t] = 1'b1;
          end
        end
        "L": begin
          int level;
          if (tokens.size() != 4 || !read_time(tokens, 1, line_number, index) ||
              !read_int(tokens[3], "level", line_number, level) || level < 0 || level > 1 ||
              index < -longint'(PHASES) || index >= longint'(last_crossing + 1) * longint'(PHASES)) begin
            tb_error($sformatf("expect line %0d: bad L line", line_number));
            continue;
          end
          if (irq_change_at.num() != 0 && index <= irq_trace_last) begin
            tb_error($sformatf("expect line %0d: L lines out of cycle order", line_number));
            continue;
          end
          if (irq_change_at.num() == 0) irq_trace_first = index;
          irq_trace_last = index;
          irq_change_at[index] = level;
        end
        "Z": begin
          if (tokens.size() != 2 || first < 0 || expect_total >= 0) begin
            tb_error($sformatf("expect line %0d: bad or second Z line", line_number));
            continue;
          end
          expect_total = first;
        end
        "A": read_apb_result(tokens, line_number, first);
        "E": begin
          if (tokens.size() != 4 || !read_time(tokens, 2, line_number, index)) begin
            tb_error($sformatf("expect line %0d: bad E line", line_number));
            continue;
          end
          expect_apb_done[first] = index;
        end
        "C": read_sum(tokens, line_number, first);
        default: tb_error($sformatf("expect line %0d: unknown command '%s'", line_number, tokens[0]));
      endcase
    end
    $fclose(file);
    foreach (expect_first[i])
      if (!expect_kind.exists(i)) tb_error($sformatf("O line for packet %0d, which has no K line", i));
    for (int i = 0; i < apb_issued; i++)
      if (!expect_apb_done.exists(i)) tb_error($sformatf("APB operation %0d has no E line", i));
  endfunction

  // FAULT INJECTION
  task automatic inject(longint index);
    if (upset_at.exists(index)) begin
      for (int i = 0; i < upset_at[index]; i++) begin
        if (upset_count == 0) begin
          tb_error("U command, but no vae_tmr_reg instance registered an upset hook");
          break;
        end
        upset_target = int'($urandom_range(upset_count - 1, 0));
        upset_copy   = $urandom_range(2, 0);
        upset_bit    = $urandom_range(upset_width[upset_target] - 1, 0);
        if (upsets_done < SHOW_LIMIT)
          $display("UPSET %s copy %0d bit %0d", upset_name[upset_target], upset_copy, upset_bit);
        upset_request++;
        #0;  // let the hook see this request before the next one
        upsets_done++;
      end
    end
    if (flip_at.exists(index)) begin
      foreach (flip_at[index][i]) begin
        ram_flip = flip_at[index][i];
        ram_flip_request++;
        #0;
      end
    end
  endtask

  // OUTPUTS AFTER A RESET EDGE
  // Every output is registered, so the first cycle with i_rst_n low still shows the state from
  // before. One mismatch is counted per reset.
  bit reset_reported;

  function automatic void check_reset_outputs(longint index);
    if (index == 0 || !reset_at[index-1]) begin
      reset_reported = 1'b0;
      return;
    end
    if (!reset_reported && (ro_valid !== 1'b0 || ro_last !== 1'b0 || ro_data !== '0 || busy !== 1'b0 ||
                            irq !== 1'b0 || pready !== 1'b0)) begin
      reset_reported = 1'b1;
      mismatch($sformatf("cycle %0d after a reset edge: o_ro_valid %0b, o_ro_last %0b, o_ro_data %08h, o_busy %0b, o_irq %0b, o_pready %0b",
                         index - longint'(PREROLL_CYCLES), ro_valid, ro_last, ro_data, busy, irq, pready));
    end
  endfunction

  // INTERRUPT TRACE
  // From the first L line on, o_irq is compared in every cycle, the cycles before crossing 0
  // included. One mismatch is counted per run of differing cycles.
  int irq_expected;
  bit irq_differs;

  function automatic void check_irq_trace(longint index);
    if (irq_change_at.num() == 0 || index < irq_trace_first) return;
    if (irq_change_at.exists(index)) irq_expected = irq_change_at[index];
    irq_cycles_compared++;
    if (irq === 1'(irq_expected)) begin
      irq_differs = 1'b0;
      return;
    end
    irq_cycles_differing++;
    if (!irq_differs)
      mismatch($sformatf("crossing %0d phase %0d: o_irq %0b, expected %0d from the L lines", crossing_of(index),
                         phase_of(index), irq, irq_expected));
    irq_differs = 1'b1;
  endfunction

  // ONE CYCLE OF CHECKS
  function automatic void check_cycle(longint index);
    int crossing = int'(index / PHASES);
    if (index % PHASES == 0) begin
      if (expect_irq.exists(crossing)) begin
        levels_compared++;
        if (irq !== 1'(expect_irq[crossing]))
          mismatch($sformatf("crossing %0d: o_irq %0b, expected %0d", crossing, irq, expect_irq[crossing]));
      end
      if (expect_busy.exists(crossing)) begin
        levels_compared++;
        if (busy !== 1'(expect_busy[crossing]))
          mismatch($sformatf("crossing %0d: o_busy %0b, expected %0d", crossing, busy, expect_busy[crossing]));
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
    string verdict;
    string ending = "";
    if (!aborted) begin
      foreach (expect_kind[i])
        if (i >= int'(packets_seen))
          mismatch($sformatf("packet %0d of expect line %0d never seen", i, expect_line[i]));
      if (expect_total >= 0 && int'(packets_seen) != expect_total)
        mismatch($sformatf("%0d packets seen, expected %0d", packets_seen, expect_total));
      check_apb_end();
    end

    // FIGURES
    passed = mismatches == 0 && tb_errors == 0 && !aborted;
    if (windows != 0) begin
      real percent = window_cycles == 0 ? 0.0 : 100.0 * real'(window_words) / real'(window_cycles);
      $display("UTILIZATION %0d/%0d %0.1f", window_words, window_cycles, percent);
      if (window_cycles == 0 || percent < UTILIZATION_TARGET) begin
        $display("TARGET utilization %0.1f%% is below %0.1f%%", percent, UTILIZATION_TARGET);
        passed = 1'b0;
      end
    end
    $display("NOTE receiver: %0d packets (%0d cut by reset, %0d with a failing CRC), %0d words, %0d event numbers chained",
             packets_seen, packets_cut, packets_crc_bad, words_taken, events_chained);
    $display("NOTE %0d APB completion cycles compared, %0d moved by an earlier access", apb_cycles_compared,
             apb_cycles_moved);
    if (irq_change_at.num() != 0)
      $display("NOTE o_irq compared in %0d cycles against %0d L lines, %0d cycles differ", irq_cycles_compared,
               irq_change_at.num(), irq_cycles_differing);
    if (uses_upset) $display("NOTE %0d upset(s) injected over %0d hook(s)", upsets_done, upset_count);
    if (upset_done != upsets_done) begin
      $display("ERROR the hooks applied %0d of %0d upsets", upset_done, upsets_done);
      passed = 1'b0;
    end
    if (ram_fill) $display("NOTE %0d RAM macros filled from seed %0d", ram_macros_filled, ram_fill_seed);
    if (ram_fill && ram_macros_filled != RING_MACROS + STORE_MACROS) begin
      $display("ERROR %0d of %0d RAM macros filled", ram_macros_filled, RING_MACROS + STORE_MACROS);
      passed = 1'b0;
    end
    if (ram_flip_request != ram_flips_done) begin
      $display("ERROR the hooks applied %0d of %0d RAM bit flips", ram_flips_done, ram_flip_request);
      passed = 1'b0;
    end

    verdict = passed ? "PASS" : "FAIL";
    if (aborted) ending = ", stopped early";
    $display("%s: %0d packets compared, %0d first-word cycles, %0d APB results, %0d levels, %0d mismatches, %0d testbench errors%s",
             verdict, packets_compared, first_words_compared, apb_compared, levels_compared, mismatches,
             tb_errors, ending);
    if (passed) $finish;
    else $fatal(1, "case failed");
  endtask

  // WATCHDOG
  bit case_ready;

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
    void'($urandom(seed));
    $display("NOTE case %s, seed %0d, N_MODULES %0d, EVENTS %0d", stim_path, seed, N_MODULES, EVENTS);

    read_stimulus();
    build_pattern();
    place_commands();
    read_expectation();
`ifdef VAE_TB_NO_UPSET
    if (uses_upset) tb_error("U commands, but the upset hooks are compiled out of this build");
`endif
`ifdef VAE_EVB_TB_NO_RAM_HOOKS
    if (uses_ram) tb_error("M or V commands, but the RAM hooks are compiled out of this build");
`endif
    if (tb_errors != 0) begin
      $display("FAIL: %0d error(s) reading the case", tb_errors);
      $fatal(1, "case files");
    end
    ram_fill_ready = 1'b1;
    case_ready = 1'b1;

    for (longint index = 0; index <= end_cycle; index++) begin
      @(posedge clk);
      #1;
      rst_n = !reset_at[index];
      bx_strobe = strobe_at[index];
      bcr = bcr_at[index];

      @(negedge clk);
      check_reset_outputs(index);
      check_irq_trace(index - longint'(PREROLL_CYCLES));
      if (index >= PREROLL_CYCLES) check_cycle(index - PREROLL_CYCLES);
      inject(index);
      if (aborted) break;
    end
    @(posedge clk);
    #1;
    check_apb();
    finish_case();
  end

  // ASSERTIONS
  a_outputs_known :
  assert property (@(negedge clk) disable iff (!rst_n) !$isunknown({busy, irq}));

endmodule
