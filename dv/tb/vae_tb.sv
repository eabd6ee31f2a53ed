// Top-level testbench that plays one case and checks every crossing.
module vae_tb
  import vae_tb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
);

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned PHASES = 9;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned PREROLL_CYCLES = RESET_CYCLES + 9;  // crossing 0 phase 0 is this cycle
  localparam int unsigned MISMATCH_LIMIT = 20;
  localparam int unsigned SHOW_LIMIT = 40;
  localparam real UTILIZATION_TARGET = 0.95;

  typedef enum byte {
    EXPECT_NONE,
    EXPECT_LANES,
    EXPECT_ZERO,
    EXPECT_SKIP
  } expect_kind_e;

  typedef enum byte {
    LANES_UNCHECKED,
    LANES_HOLD,
    LANES_ZERO
  } lane_mode_e;

  typedef struct {
    int bank;
    int word;
    int bit_index;
    int line;
  } weight_flip_t;

  // CLOCK AND DUT SIGNALS
  logic                             clk;
  logic                             rst_n;
  logic                             bx_strobe;
  logic                             bcr;
  logic [N_MODULES-1:0]             mod_valid;
  logic [N_MODULES-1:0][63:0]       mod_data;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic [11:0]                      paddr;
  logic [31:0]                      pwdata;
  logic [31:0]                      prdata;
  logic                             pready;
  logic                             pslverr;
  logic [N_LANES-1:0][31:0]         lane_data;
  logic                             lane_strobe;
  logic                             irq;
  longint                           cycle;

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

  // CASE STATE
  string stim_path;
  string expect_path;
  int unsigned seed;
  int last_crossing;
  longint end_cycle;

  bit strobe_at[];  // per cycle from the start of simulation
  bit bcr_at[];
  bit reset_at[];
  int upset_at[longint];
  weight_flip_t flip_at[longint][$];
  bit uses_upset;
  bit uses_weight_flip;

  expect_kind_e expect_kind[];
  int lane_phase_from[int];  // G lines
  int boundary_of[longint];  // cycle of each L, Z or D boundary to its crossing
  bit relock_at[longint];  // R lines
  logic [31:0] expect_lane[];
  int expect_irq[];
  logic [31:0] expect_apb_data[int];
  logic [31:0] expect_apb_mask[int];
  logic expect_apb_error[int];
  longint expect_apb_done[int];  // E lines, cycle from crossing 0 phase 0
  int slot_map_at[int][MAX_MODULES];
  int flood_module[int];
  int fixed_expected[int];
  record_t expect_records[MAX_MODULES][$];
  int sum_total[$];
  int sum_operations[$][$];
  logic [31:0] apb_read_data[int];
  longint apb_start_of[int];
  int apb_issued;

  // RESULTS
  int unsigned crossings_compared;
  int unsigned relocks_compared;
  int unsigned words_compared;
  int unsigned apb_compared;
  int unsigned apb_cycles_compared;
  int unsigned apb_cycles_moved;
  int unsigned records_compared;
  int unsigned mismatches;
  int unsigned receiver_errors;
  int unsigned receiver_blind;
  int unsigned records_cut;
  int unsigned fixed_checked;
  int unsigned fixed_off;
  longint pool_slots;
  longint pool_words;
  int unsigned flood_crossings;
  int unsigned other_truncations;
  int unsigned flood_named;  // O crossings that name the flooding module
  int unsigned upsets_done;
  int unsigned weight_flips_done;
  bit aborted;

  int fixed_words[MAX_MODULES];
  bit slot_map_known;
  record_t received[MAX_MODULES];
  logic [N_LANES-1:0][31:0] held_lanes;
  logic [N_LANES-1:0][31:0] previous_lanes;
  lane_mode_e lane_mode;

  // MISMATCH REPORTING
  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= SHOW_LIMIT) $display("MISMATCH %s", text);
    if (mismatches >= MISMATCH_LIMIT) aborted = 1'b1;
  endfunction

  function automatic void receiver_mismatch(string text);
    receiver_errors++;
    mismatch({"receiver: ", text});
  endfunction

  `include "vae_tb_case.svh"

  // CASE-FILE HOOKS
  function automatic int stim_fields(byte command);
    case (command)
      "P": return 3;
      "F": return 11;
      "J": return 5;
      "W": return 5;
      "R": return 4;
      "B", "S", "U": return 3;
      "N", "Q": return 2;
      "X": return 4;
      "V": return 6;
      default: return -1;
    endcase
  endfunction

  function automatic bit read_params(string tokens[$], int line_number);
    int modules;
    int lanes;
    if (!read_int(tokens[1], "n_modules", line_number, modules)) return 0;
    if (!read_int(tokens[2], "n_lanes", line_number, lanes)) return 0;
    if (modules != int'(N_MODULES) || lanes != int'(N_LANES))
      tb_error($sformatf("case is for N_MODULES %0d N_LANES %0d, testbench built for %0d %0d",
                         modules, lanes, N_MODULES, N_LANES));
    return 1;
  endfunction

  function automatic bit take_untimed(stim_line_t entry);
    return 0;
  endfunction

  // STROBE, BCR AND RESET PATTERN
  // The design samples the strobe pin, so the strobe of crossing k is driven
  // in the last cycle of crossing k - 1. The grid stays at nine cycles, and
  // after a relock the expectation moves the lane boundary with G lines.
  function automatic void build_pattern();
    longint cycles = PREROLL_CYCLES + longint'(last_crossing + 1) * PHASES;
    strobe_at = new[cycles];
    bcr_at = new[cycles];
    reset_at = new[cycles];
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
        "U": begin
          uses_upset = 1'b1;
          if (upset_at.exists(index)) upset_at[index]++;
          else upset_at[index] = 1;
        end
        "V": begin
          weight_flip_t flip;
          bit good = 1'b1;
          good &= read_int(entry.tokens[3], "bank", entry.line, flip.bank);
          good &= read_int(entry.tokens[4], "word", entry.line, flip.word);
          good &= read_int(entry.tokens[5], "bit", entry.line, flip.bit_index);
          flip.line = entry.line;
          if (good && (flip.bank < 0 || flip.bank > 1 || flip.word < 0 || flip.word > 162 ||
                       flip.bit_index < 0 || flip.bit_index > 38)) begin
            tb_error($sformatf("stim line %0d: weight flip out of range", entry.line));
            good = 1'b0;
          end
          uses_weight_flip = 1'b1;
          if (good) flip_at[index].push_back(flip);
        end
        default: tb_error($sformatf("stim line %0d: unhandled command", entry.line));
      endcase
    end
  endfunction

  // EXPECTATION FILE
  function automatic void read_expectation();
    int file;
    int line_number;
    string text;
    string tokens[$];
    expect_kind = new[last_crossing + 1];
    expect_lane = new[(last_crossing + 1) * N_LANES];
    expect_irq = new[last_crossing + 1];
    foreach (expect_irq[k]) expect_irq[k] = -1;
    file = $fopen(expect_path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open expectation file '%s'", expect_path));
      return;
    end
    line_number = 0;
    while ($fgets(text, file) > 0) begin
      int crossing;
      logic [63:0] value;
      bit good;
      line_number++;
      split_words(text, tokens);
      if (tokens.size() == 0 || tokens[0].getc(0) == "#") continue;
      good = 1'b1;
      if (tokens.size() < 2 || tokens[0].len() != 1) begin
        tb_error($sformatf("expect line %0d: cannot parse '%s'", line_number, tokens[0]));
        continue;
      end
      good &= read_int(tokens[1], "first field", line_number, crossing);
      if (!good) continue;
      if (!(tokens[0] inside {"A", "C", "E"}) && (crossing < 0 || crossing > last_crossing)) begin
        tb_error($sformatf("expect line %0d: crossing %0d outside the case", line_number, crossing));
        continue;
      end
      case (tokens[0])
        "L": begin
          if (tokens.size() != 2 + N_LANES) begin
            tb_error($sformatf("expect line %0d: L needs %0d lane words", line_number, N_LANES));
            continue;
          end
          if (expect_kind[crossing] != EXPECT_NONE)
            tb_error($sformatf("expect line %0d: crossing %0d expected twice", line_number, crossing));
          expect_kind[crossing] = EXPECT_LANES;
          for (int n = 0; n < int'(N_LANES); n++) begin
            good &= read_hex(tokens[2+n], "lane word", line_number, value);
            expect_lane[crossing*N_LANES+n] = value[31:0];
          end
        end
        "Z", "D": begin
          if (expect_kind[crossing] != EXPECT_NONE)
            tb_error($sformatf("expect line %0d: crossing %0d expected twice", line_number, crossing));
          expect_kind[crossing] = tokens[0] == "Z" ? EXPECT_ZERO : EXPECT_SKIP;
        end
        "G", "R": begin
          int phase;
          if (tokens.size() != 3 || !read_int(tokens[2], "phase", line_number, phase) || phase < 0 ||
              phase >= int'(PHASES)) begin
            tb_error($sformatf("expect line %0d: bad %s line", line_number, tokens[0]));
            continue;
          end
          if (tokens[0] == "G") lane_phase_from[crossing] = phase;
          else relock_at[longint'(crossing) * PHASES + phase] = 1'b1;
        end
        "I": begin
          int level;
          if (tokens.size() != 3 || !read_int(tokens[2], "level", line_number, level) || level > 1) begin
            tb_error($sformatf("expect line %0d: bad I line", line_number));
            continue;
          end
          expect_irq[crossing] = level;
        end
        "A": read_apb_result(tokens, line_number, crossing);
        "E": begin
          int done_crossing;
          int done_phase;
          if (tokens.size() != 4 || !read_int(tokens[2], "crossing", line_number, done_crossing) ||
              !read_int(tokens[3], "phase", line_number, done_phase) || done_phase < 0 ||
              done_phase >= int'(PHASES)) begin
            tb_error($sformatf("expect line %0d: bad E line", line_number));
            continue;
          end
          expect_apb_done[crossing] = longint'(done_crossing) * longint'(PHASES) + longint'(done_phase);
        end
        "M": begin
          if (tokens.size() != 2 + N_MODULES) begin
            tb_error($sformatf("expect line %0d: M needs %0d fixed widths", line_number, N_MODULES));
            continue;
          end
          for (int m = 0; m < int'(MAX_MODULES); m++) begin
            int width = 0;
            if (m < int'(N_MODULES)) good &= read_int(tokens[2+m], "fixed width", line_number, width);
            slot_map_at[crossing][m] = width;
          end
        end
        "O": begin
          int module_index = -1;
          if (tokens.size() > 3 ||
              (tokens.size() == 3 && !read_int(tokens[2], "module", line_number, module_index))) begin
            tb_error($sformatf("expect line %0d: bad O line", line_number));
            continue;
          end
          flood_module[crossing] = module_index;
        end
        "K": begin
          int records;
          if (tokens.size() != 3 || !read_int(tokens[2], "records", line_number, records)) begin
            tb_error($sformatf("expect line %0d: bad K line", line_number));
            continue;
          end
          fixed_expected[crossing] = records;
        end
        "T": begin
          record_t record;
          int module_index;
          if (tokens.size() < 8) begin
            tb_error($sformatf("expect line %0d: T needs at least 7 fields", line_number));
            continue;
          end
          record = '{default: 0, entries: '{default: '0}};
          record.crossing = crossing;
          record.line = line_number;
          good &= read_int(tokens[2], "module", line_number, module_index);
          good &= read_hex(tokens[3], "bx", line_number, value);
          record.bx = int'(value[11:0]);
          good &= read_int(tokens[4], "n", line_number, record.count);
          good &= read_int(tokens[5], "sum", line_number, record.sum);
          good &= read_int(tokens[6], "age", line_number, record.age);
          good &= read_int(tokens[7], "cut", line_number, record.cut);
          if (!good) continue;
          if (module_index < 0 || module_index >= int'(N_MODULES) || record.count < 0 ||
              record.count > int'(MAX_ENTRIES) || tokens.size() != 8 + record.count) begin
            tb_error($sformatf("expect line %0d: bad T line", line_number));
            continue;
          end
          for (int e = 0; e < record.count; e++) begin
            good &= read_hex(tokens[8+e], "entry", line_number, value);
            record.entries[e] = value[12:0];
          end
          record.words = 2 + (record.count + 1) / 2;
          expect_records[module_index].push_back(record);
        end
        "C": read_sum(tokens, line_number, crossing);
        default: tb_error($sformatf("expect line %0d: unknown command '%s'", line_number, tokens[0]));
      endcase
    end
    $fclose(file);
    place_boundaries();
    foreach (flood_module[k]) begin
      if (expect_kind[k] != EXPECT_LANES)
        tb_error($sformatf("O line for crossing %0d, which has no L line", k));
    end
    foreach (fixed_expected[k]) begin
      if (expect_kind[k] != EXPECT_LANES)
        tb_error($sformatf("K line for crossing %0d, which has no L line", k));
    end
    for (int i = 0; i < apb_issued; i++)
      if (!expect_apb_done.exists(i)) tb_error($sformatf("APB operation %0d has no E line", i));
  endfunction

  // Each L, Z or D line starts its mode at the lane phase of its crossing,
  // and the mode lasts until the next boundary, relock or reset.
  function automatic void place_boundaries();
    int phase = 0;
    for (int k = 0; k <= last_crossing; k++) begin
      longint index;
      bit relock = 1'b0;
      if (lane_phase_from.exists(k)) phase = lane_phase_from[k];
      for (int p = 0; p < int'(PHASES); p++) if (relock_at.exists(longint'(k) * PHASES + p)) relock = 1'b1;
      if (expect_kind[k] == EXPECT_NONE) begin
        if (!relock) tb_error($sformatf("crossing %0d has no expectation", k));
        continue;
      end
      index = longint'(k) * PHASES + phase;
      if (relock_at.exists(index))
        tb_error($sformatf("crossing %0d: a lane boundary and a relock in the same cycle", k));
      boundary_of[index] = k;
    end
  endfunction

  // FAULT INJECTION
`ifndef VAE_TB_NO_WEIGHT_FLIP
  // Generate-block indices must be constants, so every group of words is named in full. Word w
  // is word w mod 48 of group w div 48 in its bank, and the set words are group 3.
  task automatic flip_weight(weight_flip_t flip);
    logic [38:0] mask = 39'(1) << flip.bit_index;
    int index = flip.word % 48;
    case (4 * flip.bank + flip.word / 48)
      0: dut.u_cfg.u_wbank.g_bank[0].g_dense[0].u_words.mem_r[index] ^= mask;
      1: dut.u_cfg.u_wbank.g_bank[0].g_dense[1].u_words.mem_r[index] ^= mask;
      2: dut.u_cfg.u_wbank.g_bank[0].g_dense[2].u_words.mem_r[index] ^= mask;
      3: dut.u_cfg.u_wbank.g_bank[0].u_set.u_words.mem_r[index] ^= mask;
      4: dut.u_cfg.u_wbank.g_bank[1].g_dense[0].u_words.mem_r[index] ^= mask;
      5: dut.u_cfg.u_wbank.g_bank[1].g_dense[1].u_words.mem_r[index] ^= mask;
      6: dut.u_cfg.u_wbank.g_bank[1].g_dense[2].u_words.mem_r[index] ^= mask;
      7: dut.u_cfg.u_wbank.g_bank[1].u_set.u_words.mem_r[index] ^= mask;
      default: tb_error($sformatf("stim line %0d: no weight word to flip", flip.line));
    endcase
  endtask
`endif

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
`ifndef VAE_TB_NO_WEIGHT_FLIP
        flip_weight(flip_at[index][i]);
        weight_flips_done++;
`else
        tb_error($sformatf("stim line %0d: weight flips are compiled out of this build",
                           flip_at[index][i].line));
`endif
      end
    end
  endtask

  // LANE CHECKS
  function automatic void update_slot_map(int crossing);
    if (!slot_map_at.exists(crossing)) return;
    slot_map_known = 1'b1;
    for (int m = 0; m < int'(MAX_MODULES); m++) fixed_words[m] = slot_map_at[crossing][m];
  endfunction

  function automatic int fixed_total();
    int total = 0;
    for (int m = 0; m < int'(N_MODULES); m++) total += fixed_words[m];
    return total;
  endfunction

  // Every differing word counts, and one line per crossing shows them all.
  function automatic void compare_words(int crossing, int phase, logic [N_LANES-1:0][31:0] wanted);
    string expected_text = "";
    string seen_text = "";
    int differing = 0;
    for (int n = 0; n < int'(N_LANES); n++) begin
      expected_text = {expected_text, $sformatf(" %08h", wanted[n])};
      seen_text = {seen_text, $sformatf(" %08h", lane_data[n])};
      if (lane_data[n] !== wanted[n]) differing++;
    end
    if (differing == 0) return;
    mismatches += differing - 1;
    mismatch($sformatf("crossing %0d phase %0d: %0d lane word(s) differ\n  expected%s\n  seen    %s",
                       crossing, phase, differing, expected_text, seen_text));
  endfunction

  function automatic void check_lanes(int crossing);
    logic [N_LANES-1:0][31:0] wanted;
    crossings_compared++;
    words_compared += N_LANES;
    if (lane_strobe !== 1'b1) mismatch($sformatf("crossing %0d: no lane strobe at phase 0", crossing));
    for (int n = 0; n < int'(N_LANES); n++) wanted[n] = expect_lane[crossing*N_LANES+n];
    compare_words(crossing, 0, wanted);
  endfunction

  function automatic void check_zero(int crossing, int phase, bit boundary);
    if (boundary) begin
      crossings_compared++;
      words_compared += N_LANES;
    end
    if (lane_strobe !== 1'b0)
      mismatch($sformatf("crossing %0d phase %0d: lane strobe where none is expected", crossing, phase));
    compare_words(crossing, phase, '0);
  endfunction

  function automatic void check_hold(int crossing, int phase);
    if (lane_strobe !== 1'b0)
      mismatch($sformatf("crossing %0d: lane strobe in phase %0d", crossing, phase));
    if (lane_data !== held_lanes)
      mismatch($sformatf("crossing %0d: lane words change in phase %0d", crossing, phase));
  endfunction

  // FIXED RECORDS
  // With a slot map every module's fixed words are compared on their own,
  // and a record equal to the one of a nearby crossing is reported as a
  // latency error. Without a slot map the whole crossing decides.
  function automatic void check_fixed(int crossing);
    int records = fixed_expected[crossing];
    int lane = 1;
    int unmasked = 0;
    int off = 0;
    if (!slot_map_known) begin
      for (int n = 0; n < int'(N_LANES); n++)
        if (lane_data[n] !== expect_lane[crossing*N_LANES+n]) off = records;
      fixed_checked += records;
      fixed_off += off;
      return;
    end
    for (int m = 0; m < int'(N_MODULES); m++) begin
      bit masked = expect_lane[crossing*N_LANES][14-6*m];
      bit differs = 1'b0;
      if (fixed_words[m] == 0) continue;
      for (int w = 0; w < fixed_words[m] && lane + w < int'(N_LANES); w++)
        if (lane_data[lane+w] !== expect_lane[crossing*N_LANES+lane+w]) differs = 1'b1;
      if (!masked) begin
        unmasked++;
        if (differs) begin
          off++;
          for (int delta = -3; delta <= 3; delta++) begin
            int other = crossing + delta;
            bit same = 1'b1;
            if (delta == 0 || other < 0 || other > last_crossing || expect_kind[other] != EXPECT_LANES)
              continue;
            for (int w = 0; w < fixed_words[m] && lane + w < int'(N_LANES); w++)
              if (lane_data[lane+w] !== expect_lane[other*N_LANES+lane+w]) same = 1'b0;
            if (same)
              $display("NOTE crossing %0d module %0d: the fixed record is the one expected in crossing %0d",
                       crossing, m, other);
          end
        end
      end
      lane += fixed_words[m];
    end
    if (unmasked != records)
      tb_error($sformatf("crossing %0d: K line gives %0d fixed records, the slot map and header give %0d",
                         crossing, records, unmasked));
    fixed_checked += unmasked;
    fixed_off += off;
  endfunction

  // REFERENCE RECEIVER
  // Pool words are parsed back into records by module. A complete record is
  // compared with the next T line of its module. A record that stops early
  // is a truncation only when the next header 0 of the module has cut set.
  function automatic string describe(int m, record_t record);
    return $sformatf("module %0d record from crossing %0d (n %0d, bx %03h, %0d of %0d words)", m,
                     record.first, record.count, record.bx, record.words,
                     2 + (record.count + 1) / 2);
  endfunction

  function automatic void compare_record(int m);
    record_t seen = received[m];
    record_t wanted;
    string where = describe(m, seen);
    received[m].open = 1'b0;
    if (expect_records[m].size() == 0) begin
      receiver_mismatch($sformatf("%s is not expected", where));
      return;
    end
    wanted = expect_records[m].pop_front();

    // RESYNCHRONIZE
    // An extra or a missing record is reported once, and the comparison goes
    // on with the records that follow it.
    while (seen.crossing > wanted.crossing && expect_records[m].size() != 0) begin
      receiver_mismatch($sformatf("module %0d record of expect line %0d (ending in crossing %0d) never seen", m,
                                  wanted.line, wanted.crossing));
      wanted = expect_records[m].pop_front();
    end
    if (seen.crossing < wanted.crossing) begin
      receiver_mismatch($sformatf("%s ends in crossing %0d, where no record is expected", where,
                                  seen.crossing));
      expect_records[m].push_front(wanted);
      return;
    end
    records_compared++;
    if (seen.crossing != wanted.crossing || seen.count != wanted.count || seen.bx != wanted.bx) begin
      receiver_mismatch($sformatf("%s ends in crossing %0d, expected line %0d: n %0d, bx %03h, end in crossing %0d",
                                  where, seen.crossing, wanted.line, wanted.count, wanted.bx,
                                  wanted.crossing));
      return;
    end
    if (seen.sum != wanted.sum || seen.age != wanted.age || seen.cut != wanted.cut)
      receiver_mismatch($sformatf("%s: sum %0d age %0d cut %0d, expected sum %0d age %0d cut %0d", where,
                                  seen.sum, seen.age, seen.cut, wanted.sum, wanted.age, wanted.cut));
    for (int e = 0; e < seen.count; e++) begin
      if (seen.entries[e] !== wanted.entries[e]) begin
        receiver_mismatch($sformatf("%s: entry %0d is %04h, expected %04h", where, e, seen.entries[e],
                                    wanted.entries[e]));
        break;
      end
    end
  endfunction

  function automatic void receive_word(int m, int crossing, logic [31:0] word);
    if (word[31:30] == 2'b10) begin
      if (received[m].open) begin
        if (word[4]) records_cut++;
        else
          receiver_mismatch($sformatf("%s stops without a flagged truncation, so word(s) were lost",
                                      describe(m, received[m])));
      end
      received[m] = '{default: 0, entries: '{default: '0}};
      received[m].open = 1'b1;
      received[m].first = crossing;
      received[m].words = 1;
      received[m].count = int'(word[29:24]);
      received[m].sum = int'(word[23:10]);
      received[m].age = int'(word[9:5]);
      received[m].cut = int'(word[4]);
      received[m].bx = -1;
      if (word[3:0] != 4'h0 || received[m].count > int'(MAX_ENTRIES))
        receiver_mismatch($sformatf("module %0d crossing %0d: malformed header 0 %08h", m, crossing, word));
    end else if (word[31:30] == 2'b11) begin
      if (!received[m].open || received[m].words != 1) begin
        receiver_mismatch($sformatf("module %0d crossing %0d: header 1 %08h does not follow a header 0", m,
                                    crossing, word));
        return;
      end
      if (word[29:12] != '0)
        receiver_mismatch($sformatf("module %0d crossing %0d: malformed header 1 %08h", m, crossing, word));
      received[m].bx = int'(word[11:0]);
      received[m].words = 2;
    end else begin
      int pair;
      if (!received[m].open || received[m].words < 2) begin
        receiver_mismatch($sformatf("module %0d crossing %0d: payload word %08h outside a record (duplicated?)",
                                    m, crossing, word));
        return;
      end
      pair = received[m].words - 2;
      if (word[31:26] != '0 || (2 * pair + 1 >= received[m].count && word[25:13] != '0))
        receiver_mismatch($sformatf("module %0d crossing %0d: payload word %08h has unused bits set", m,
                                    crossing, word));
      received[m].entries[2*pair] = word[12:0];
      if (2 * pair + 1 < int'(MAX_ENTRIES)) received[m].entries[2*pair+1] = word[25:13];
      received[m].words++;
    end
    received[m].crossing = crossing;
    if (received[m].words == 2 + (received[m].count + 1) / 2) compare_record(m);
  endfunction

  // Without an M line the pool start comes from the expected lanes. No
  // threshold word is ever zero, so the last nonzero expected lane holds
  // the last expected pool word.
  int inferred_pool_start = -1;

  function automatic int pool_start(int crossing);
    int expected_words = 0;
    int last_nonzero = 0;
    if (slot_map_known) return 1 + fixed_total();
    for (int m = 0; m < int'(N_MODULES); m++)
      expected_words += int'(expect_lane[crossing*N_LANES][17-6*m-:3]);
    for (int n = 1; n < int'(N_LANES); n++)
      if (expect_lane[crossing*N_LANES+n] != '0) last_nonzero = n;
    if (expected_words > 0 && last_nonzero - expected_words + 1 >= 1)
      inferred_pool_start = last_nonzero - expected_words + 1;
    return inferred_pool_start;
  endfunction

  function automatic void receive_crossing(int crossing);
    logic [31:0] header = lane_data[0];
    int pool_size;
    int total;
    int lane;
    int start = pool_start(crossing);
    if (lane_strobe !== 1'b1 || header[31:30] != 2'b10) return;
    total = 0;
    for (int m = 0; m < int'(N_MODULES); m++) total += int'(header[17-6*m-:3]);
    if (start < 0) begin
      if (total != 0 || flood_module.exists(crossing)) receiver_blind++;
      return;
    end
    pool_size = int'(N_LANES) - start;
    if (pool_size < 0) begin
      tb_error($sformatf("crossing %0d: the M line leaves no room for the pool", crossing));
      return;
    end
    if (total > pool_size) begin
      receiver_mismatch($sformatf("crossing %0d: header %08h claims %0d pool words, the pool has %0d",
                                  crossing, header, total, pool_size));
      return;
    end

    // POOL WORDS BY MODULE
    lane = start;
    for (int m = 0; m < int'(N_MODULES); m++) begin
      for (int w = 0; w < int'(header[17-6*m-:3]); w++) begin
        receive_word(m, crossing, lane_data[lane]);
        lane++;
      end
    end

    // FLOOD FIGURES
    if (flood_module.exists(crossing)) begin
      flood_crossings++;
      if (flood_module[crossing] >= 0) flood_named++;
      pool_slots += pool_size;
      pool_words += total;
      for (int m = 0; m < int'(N_MODULES); m++)
        if (flood_module[crossing] >= 0 && m != flood_module[crossing] && header[12-6*m])
          other_truncations++;
    end
  endfunction

  // Cycles before crossing 0 belong to crossing -1 and below.
  function automatic longint crossing_of(longint index);
    longint phases = longint'(PHASES);
    return index >= 0 ? index / phases : -((phases - 1 - index) / phases);
  endfunction

  function automatic longint phase_of(longint index);
    return index - crossing_of(index) * longint'(PHASES);
  endfunction

  // OUTPUTS AFTER A RESET EDGE
  // Every output is registered, so the first cycle with i_rst_n low still
  // shows the state from before. From the cycle after each reset edge to
  // the first cycle with i_rst_n high the outputs must be quiet. One
  // mismatch is counted per reset.
  bit reset_reported;

  function automatic void check_reset_outputs(longint index);
    if (index == 0 || !reset_at[index-1]) begin
      reset_reported = 1'b0;
      return;
    end
    lane_mode = LANES_ZERO;
    if (!reset_reported && (pready !== 1'b0 || lane_strobe !== 1'b0 || lane_data !== '0 || irq !== 1'b0)) begin
      reset_reported = 1'b1;
      mismatch($sformatf("cycle %0d after a reset edge: o_pready %0b, o_lane_strobe %0b, o_irq %0b, lanes %0h",
                         longint'(index) - longint'(PREROLL_CYCLES), pready, lane_strobe, irq, lane_data));
    end
  endfunction

  // ONE CYCLE OF CHECKS
  function automatic void check_cycle(longint index);
    int crossing = int'(index / PHASES);
    int phase = int'(index % PHASES);
    if (phase == 0) begin
      update_slot_map(crossing);
      if (expect_irq[crossing] >= 0 && irq !== 1'(expect_irq[crossing]))
        mismatch($sformatf("crossing %0d: o_irq %0b, expected %0d", crossing, irq, expect_irq[crossing]));
    end

    // RELOCK BOUNDARY
    // The lanes keep the words of the crossing that was cut short for one
    // more cycle and read zero from then until the next boundary.
    if (relock_at.exists(index)) begin
      relocks_compared++;
      if (lane_strobe !== 1'b0)
        mismatch($sformatf("relock at crossing %0d phase %0d: lane strobe", crossing, phase));
      if (lane_data !== previous_lanes)
        mismatch($sformatf("relock at crossing %0d phase %0d: lane words change", crossing, phase));
      lane_mode = LANES_ZERO;
    end else if (boundary_of.exists(index)) begin
      int k = boundary_of[index];
      case (expect_kind[k])
        EXPECT_LANES: begin
          check_lanes(k);
          if (fixed_expected.exists(k)) check_fixed(k);
          receive_crossing(k);
          held_lanes = lane_data;
          lane_mode = LANES_HOLD;
        end
        EXPECT_ZERO: begin
          check_zero(k, phase, 1'b1);
          lane_mode = LANES_ZERO;
        end
        default: lane_mode = LANES_UNCHECKED;
      endcase
    end else begin
      case (lane_mode)
        LANES_HOLD: check_hold(crossing, phase);
        LANES_ZERO: check_zero(crossing, phase, 1'b0);
        default: ;
      endcase
    end
    check_apb();
  endfunction

  // END OF CASE
  task automatic finish_case();
    bit passed;
    real utilization;
    string verdict;
    string ending = "";
    for (int m = 0; m < int'(N_MODULES) && receiver_blind == 0; m++) begin
      foreach (expect_records[m][i])
        receiver_mismatch($sformatf("module %0d record of expect line %0d (ending in crossing %0d) never seen",
                                    m, expect_records[m][i].line, expect_records[m][i].crossing));
    end
    if (receiver_blind != 0)
      tb_error($sformatf("%0d crossing(s) carry pool words or count for utilization, but the pool start is unknown",
                         receiver_blind));
    if (!aborted) begin
      check_apb_end();
    end

    // FIGURES
    passed = mismatches == 0 && tb_errors == 0 && !aborted;
    if (fixed_expected.size() != 0) begin
      $display("FIGURE fixed_records %0d", fixed_checked);
      $display("FIGURE fixed_off %0d", fixed_off);
      if (fixed_off != 0) begin
        $display("TARGET %0d fixed record(s) off", fixed_off);
        passed = 1'b0;
      end
    end
    if (flood_module.size() != 0 && receiver_blind == 0) begin
      utilization = pool_slots == 0 ? 0.0 : real'(pool_words) / real'(pool_slots);
      $display("FIGURE flood_crossings %0d", flood_crossings);
      $display("FIGURE utilization %0.3f", utilization);
      if (pool_slots == 0 || utilization < UTILIZATION_TARGET) begin
        $display("TARGET utilization %0.3f is below %0.2f", utilization, UTILIZATION_TARGET);
        passed = 1'b0;
      end
      if (flood_named != 0) $display("FIGURE other_truncations %0d", other_truncations);
      else $display("NOTE no O line names the flooding module, so other_truncations is not measured");
      if (other_truncations != 0) begin
        $display("TARGET %0d truncation flag(s) on modules that do not flood", other_truncations);
        passed = 1'b0;
      end
    end
    if (relocks_compared != 0) $display("NOTE %0d relock boundaries checked", relocks_compared);
    $display("NOTE %0d APB completion cycles compared, %0d moved by an earlier access", apb_cycles_compared,
             apb_cycles_moved);
    if (records_compared != 0 || records_cut != 0)
      $display("NOTE receiver: %0d records compared, %0d cut by a flagged truncation", records_compared,
               records_cut);
    if (uses_upset) $display("NOTE %0d upset(s) injected over %0d hook(s)", upsets_done, upset_count);
    if (upset_done != upsets_done) begin
      $display("ERROR the hooks applied %0d of %0d upsets", upset_done, upsets_done);
      passed = 1'b0;
    end
    if (uses_weight_flip) $display("NOTE %0d weight bit(s) flipped", weight_flips_done);

    verdict = passed ? "PASS" : "FAIL";
    if (aborted) ending = ", stopped early";
    $display("%s: %0d crossings compared, %0d words compared, %0d APB results, %0d records, %0d mismatches, %0d testbench errors%s",
             verdict, crossings_compared, words_compared, apb_compared, records_compared, mismatches,
             tb_errors, ending);
    if (passed) $finish;
    else $fatal(1, "case failed");
  endtask

  // WATCHDOG
  // The grid never runs longer than the parsed case, so anything past it
  // plus a margin is a hang in the testbench or the simulator.
  bit case_ready;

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
    void'($urandom(seed));
    $display("NOTE case %s, seed %0d, N_MODULES %0d, N_LANES %0d", stim_path, seed, N_MODULES, N_LANES);

    read_stimulus();
    build_pattern();
    place_commands();
    read_expectation();
`ifdef VAE_TB_NO_UPSET
    if (uses_upset) tb_error("U commands, but the upset hooks are compiled out of this build");
`endif
    if (tb_errors != 0) begin
      $display("FAIL: %0d error(s) reading the case", tb_errors);
      $fatal(1, "case files");
    end
    case_ready = 1'b1;

    for (longint index = 0; index <= end_cycle; index++) begin
      @(posedge clk);
      #1;
      rst_n = !reset_at[index];
      bx_strobe = strobe_at[index];
      bcr = bcr_at[index];

      @(negedge clk);
      check_reset_outputs(index);
      if (index >= PREROLL_CYCLES) check_cycle(index - PREROLL_CYCLES);
      previous_lanes = lane_data;
      inject(index);
      if (aborted) break;
    end
    @(posedge clk);
    #1;
    check_apb();
    finish_case();
  end

  // ASSERTIONS
  a_lane_strobe_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lane_strobe));


endmodule
