// Random and tie-heavy modules through the selection unit against a plain sort, filter and sum.
module tb_select;
  import vae_pkg::*;

  localparam int CYCLES = 120000;
  localparam int TH_LATENCY = 6;
  localparam int TOPN_LATENCY = 6;
  localparam int TOPN_LATENCY_MAX = 12;
  localparam int STRING_W = FIXED_WORDS_MAX * LANE_W;
  localparam int PATTERNS = 6;

  typedef enum int {
    PATTERN_RANDOM,
    PATTERN_FEW_VALUES,
    PATTERN_ALL_FULL,
    PATTERN_ALL_ZERO,
    PATTERN_SPARSE,
    PATTERN_PAIRS
  } pattern_e;

  typedef struct {
    tag_t tag;
    logic [4:0] count;
    entry_t entries[CELLS_PER_CYCLE];
    logic [SUM_W-1:0] sum;
  } th_beat_t;

  typedef struct {
    tag_t tag;
    logic [STRING_W-1:0] bits;
  } topn_record_t;

  logic clk;
  logic rst_n;
  logic flush;
  tag_t in_tag;
  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] in_cells;
  tag_t topn_tag;
  logic [FIXED_WORDS_MAX-1:0][LANE_W-1:0] topn_words;
  tag_t th_tag;
  logic [4:0] th_count;
  entry_t [CELLS_PER_CYCLE-1:0] th_entries;
  logic [SUM_W-1:0] th_sum;
  logic seu_global;

  vae_select dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_tag       (in_tag),
      .i_cells     (in_cells),
      .o_topn_tag  (topn_tag),
      .o_topn_words(topn_words),
      .o_th_tag    (th_tag),
      .o_th_count  (th_count),
      .o_th_entries(th_entries),
      .o_th_sum    (th_sum),
      .o_seu_global(seu_global)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE
  function automatic logic [CODE_W-1:0] code_of(input int value);
    int top;
    if (value < 8) return CODE_W'(value);
    top = 7;
    while (((value >> top) & 1) == 0) top--;
    return {4'(top - 2), 3'((value >> (top - 3)) - 8)};
  endfunction

  function automatic logic [STRING_W-1:0] topn_reference(input int cells[CELLS], input int n,
                                                         input bit masked);
    logic [STRING_W-1:0] bits;
    bit taken[CELLS];
    entry_t entry;
    bits  = '0;
    taken = '{default: 0};
    if (masked) return bits;
    for (int rank = 0; rank < n; rank++) begin
      int best;
      best = -1;
      for (int addr = 0; addr < CELLS; addr++) begin
        if (!taken[addr] && (best < 0 || cells[addr] > cells[best])) best = addr;
      end
      taken[best] = 1;
      entry = {6'(best), code_of(cells[best])};
      for (int b = 0; b < ENTRY_W; b++) bits[ENTRY_W*rank+b] = entry[b];
    end
    return bits;
  endfunction

  // STIMULUS STATE
  int cycle;
  int slot_cells[CELLS];
  tag_t slot_tag;
  bit slot_present;
  bit slot_dead;
  pattern_e slot_pattern;
  int crossing;
  int reset_left;

  th_beat_t th_expect[int];
  topn_record_t topn_expect[int];

  int errors;
  int th_beats_seen;
  int th_sums_seen;
  int th_full_beats;
  int th_empty_beats;
  int topn_seen;
  int topn_masked_seen;
  int topn_ties_seen;
  int kills;
  int upsets;
  int n_seen[TOPN_MAX+1];
  int pattern_seen[PATTERNS];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic new_slot();
    int mode_pick;
    int pick;
    int values[4];
    slot_present = $urandom_range(0, 9) != 0;
    slot_dead = 1'b0;
    slot_pattern = pattern_e'($urandom_range(0, PATTERNS - 1));
    for (int v = 0; v < 4; v++) values[v] = $urandom_range(0, 255);
    for (int addr = 0; addr < CELLS; addr++) begin
      case (slot_pattern)
        PATTERN_RANDOM: slot_cells[addr] = $urandom_range(0, 255);
        PATTERN_FEW_VALUES: slot_cells[addr] = values[$urandom_range(0, 3)];
        PATTERN_ALL_FULL: slot_cells[addr] = 255;
        PATTERN_ALL_ZERO: slot_cells[addr] = 0;
        PATTERN_SPARSE: slot_cells[addr] = $urandom_range(0, 7) == 0 ? $urandom_range(1, 255) : 0;
        default: slot_cells[addr] = values[$urandom_range(0, 1)];
      endcase
    end
    slot_tag = '0;
    slot_tag.valid = 1'b1;
    slot_tag.mod = MOD_W'((cycle / 3) % 3);
    slot_tag.crossing = CROSS_W'(crossing);
    slot_tag.bx = BX_W'(crossing % (BX_MAX + 1));
    slot_tag.bank = 1'($urandom);
    slot_tag.due = CROSS_W'(crossing + 8);
    mode_pick = $urandom_range(0, 9);
    slot_tag.mode = mode_pick < 4 ? MODE_TOPN : mode_pick < 8 ? MODE_THRESHOLD :
        mode_pick == 8 ? MODE_ENCODER : MODE_DISABLED;
    slot_tag.top_n = TOPN_W'($urandom_range(1, TOPN_MAX));
    pick = $urandom_range(0, 5);
    slot_tag.threshold = pick == 0 ? 8'd0 : pick == 1 ? 8'd255 : pick == 2 ?
        8'(values[$urandom_range(0, 1)]) : 8'($urandom_range(0, 255));
    slot_tag.masked = $urandom_range(0, 7) == 0 || slot_tag.mode == MODE_DISABLED;
    if (slot_tag.masked) slot_cells = '{default: 0};
  endtask

  // Everything in flight whose output is not yet visible is lost, and so is the rest of the
  // module slot in progress.
  task automatic kill_in_flight();
    kills++;
    for (int due = cycle + 1; due <= cycle + TH_LATENCY; due++) begin
      if (th_expect.exists(due)) th_expect.delete(due);
    end
    for (int due = cycle + 1; due <= cycle + TOPN_LATENCY; due++) begin
      if (topn_expect.exists(due)) topn_expect.delete(due);
    end
    slot_dead = 1'b1;
  endtask

  task automatic drive_beat(input bit killed);
    int slot_cycle;
    logic [$bits(tag_t)-1:0] junk;
    slot_cycle = cycle % 3;
    junk = $bits(tag_t)'({$urandom, $urandom, $urandom});
    in_tag = tag_t'(junk);
    in_tag.valid = 1'b0;
    for (int n = 0; n < CELLS_PER_CYCLE; n++) in_cells[n] = 8'($urandom);
    if (!slot_present) return;

    in_tag = slot_tag;
    in_tag.slot_cycle = 2'(slot_cycle);
    for (int n = 0; n < CELLS_PER_CYCLE; n++) in_cells[n] = 8'(slot_cells[16*slot_cycle+n]);
    if (killed || slot_dead) return;

    if (slot_tag.mode == MODE_THRESHOLD && !slot_tag.masked) begin
      th_beat_t beat;
      int count;
      count = 0;
      beat.tag = in_tag;
      beat.entries = '{default: '0};
      beat.sum = '0;
      for (int n = 0; n < CELLS_PER_CYCLE; n++) begin
        int addr;
        addr = 16 * slot_cycle + n;
        if (slot_cells[addr] >= int'(slot_tag.threshold)) begin
          beat.entries[count] = {6'(addr), code_of(slot_cells[addr])};
          count++;
        end
      end
      beat.count = 5'(count);
      if (slot_cycle == 2) begin
        int total;
        total = 0;
        foreach (slot_cells[addr]) total += slot_cells[addr];
        beat.sum = SUM_W'(total);
      end
      th_expect[cycle+TH_LATENCY] = beat;
    end

    if (slot_tag.mode == MODE_TOPN && slot_cycle == 2) begin
      topn_record_t record;
      record.tag = in_tag;
      record.bits = topn_reference(slot_cells, int'(slot_tag.top_n), slot_tag.masked);
      topn_expect[cycle+TOPN_LATENCY] = record;
      n_seen[slot_tag.top_n]++;
      pattern_seen[slot_pattern]++;
      if (slot_tag.masked) topn_masked_seen++;
      if (slot_pattern == PATTERN_FEW_VALUES || slot_pattern == PATTERN_PAIRS) topn_ties_seen++;
    end
  endtask

  // CHECKS
  task automatic check_outputs();
    if (th_expect.exists(cycle)) begin
      th_beat_t beat;
      beat = th_expect[cycle];
      th_expect.delete(cycle);
      if (th_tag !== beat.tag) fail($sformatf("threshold tag %h, expected %h", th_tag, beat.tag));
      if (th_count !== beat.count) begin
        fail($sformatf("threshold count %0d, expected %0d", th_count, beat.count));
      end
      for (int n = 0; n < CELLS_PER_CYCLE; n++) begin
        if (th_entries[n] !== beat.entries[n]) begin
          fail($sformatf("threshold entry %0d is %h, expected %h", n, th_entries[n], beat.entries[n]
               ));
        end
      end
      if (th_sum !== beat.sum) fail($sformatf("module sum %0d, expected %0d", th_sum, beat.sum));
      th_beats_seen++;
      if (beat.tag.slot_cycle == 2) th_sums_seen++;
      if (beat.count == 16) th_full_beats++;
      if (beat.count == 0) th_empty_beats++;
    end else begin
      if (th_tag !== '0) fail($sformatf("unexpected threshold beat %h", th_tag));
      if (th_count !== '0 || th_entries !== '0 || th_sum !== '0) fail("idle threshold data");
    end

    if (topn_expect.exists(cycle)) begin
      topn_record_t record;
      record = topn_expect[cycle];
      topn_expect.delete(cycle);
      if (topn_tag !== record.tag)
        fail($sformatf("top-N tag %h, expected %h", topn_tag, record.tag));
      if (topn_words !== record.bits) begin
        fail($sformatf("top-N words %h, expected %h", topn_words, record.bits));
      end
      topn_seen++;
    end else begin
      if (topn_tag !== '0) fail($sformatf("unexpected top-N record %h", topn_tag));
      if (topn_words !== '0) fail("idle top-N words");
    end

    if (seu_global !== 1'b0) fail("SEU flag raised without an upset");
  endtask

  // UPSETS
  // One bit of one copy of a tag register flips between clock edges. The vote must hide it and
  // the SEU flag must rise until the next edge refreshes the copy.
  task automatic upset_tag();
    int copy;
    int bit_index;
    logic [$bits(tag_t)-1:0] flip;
    copy = $urandom_range(0, 2);
    bit_index = $urandom_range(0, $bits(tag_t) - 1);
    flip = '0;
    flip[bit_index] = 1'b1;
    case ($urandom_range(
        0, 6
    ))
      0: dut.g_tag[0].u_tag.copy_r[copy] ^= flip;
      1: dut.g_tag[1].u_tag.copy_r[copy] ^= flip;
      2: dut.g_tag[2].u_tag.copy_r[copy] ^= flip;
      3: dut.g_tag[3].u_tag.copy_r[copy] ^= flip;
      4: dut.g_tag[4].u_tag.copy_r[copy] ^= flip;
      5: dut.u_topn_tag.copy_r[copy] ^= flip;
      default: dut.u_th_tag.copy_r[copy] ^= flip;
    endcase
    upsets++;
    #1;
    if (seu_global !== 1'b1) fail("upset not flagged");
  endtask

  // MAIN LOOP
  initial begin
    if (TOPN_LATENCY > TOPN_LATENCY_MAX) $fatal(1, "top-N latency above its budget");
    rst_n = 1'b0;
    flush = 1'b0;
    in_tag = '0;
    in_cells = '0;
    errors = 0;
    crossing = 0;
    reset_left = 0;
    slot_present = 1'b0;
    slot_dead = 1'b0;
    kills = 0;
    upsets = 0;
    for (cycle = -4; cycle < 0; cycle++) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      bit killed;
      @(negedge clk);
      if (cycle > 1) check_outputs();

      if (cycle % 9 == 0) crossing++;
      if (cycle % 3 == 0) new_slot();

      // Flushes fall on the boundary cycle, three cycles before module 0, and now and then on
      // any cycle. Resets of two to four cycles hit mid-traffic.
      flush = (cycle % 9 == 6 && $urandom_range(0, 29) == 0) || $urandom_range(0, 599) == 0;
      if (reset_left == 0 && $urandom_range(0, 4999) == 0) reset_left = $urandom_range(2, 4);
      rst_n = reset_left == 0;
      if (reset_left > 0) reset_left--;
      killed = flush || !rst_n;
      if (killed) kill_in_flight();
      drive_beat(killed);
      if (rst_n && $urandom_range(0, 99) == 0) upset_tag();
    end

    @(negedge clk);
    $display("threshold beats %0d (sums %0d, full %0d, empty %0d), top-N records %0d",
             th_beats_seen, th_sums_seen, th_full_beats, th_empty_beats, topn_seen);
    $display("top-N masked %0d, with ties %0d, flushes and resets %0d, upsets %0d",
             topn_masked_seen, topn_ties_seen, kills, upsets);
    for (int n = 1; n <= TOPN_MAX; n++) begin
      if (n_seen[n] < 20) fail($sformatf("N = %0d seen only %0d times", n, n_seen[n]));
    end
    for (int p = 0; p < PATTERNS; p++) begin
      if (pattern_seen[p] < 20)
        fail($sformatf("pattern %0d seen only %0d times", p, pattern_seen[p]));
    end
    if (th_beats_seen < 1000 || topn_seen < 1000 || th_full_beats == 0 || th_empty_beats == 0
        || kills < 20 || upsets < 100) begin
      fail("coverage too low");
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
