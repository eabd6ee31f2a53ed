// Timer, input unit and latency ring checked against a row model of the testbench.
module tb_evb_ring;
  import vae_pkg::*;
  import vae_evb_pkg::*;

  parameter int unsigned N_MODULES = 3;

  localparam int unsigned MACROS = RING_COLUMNS * N_MODULES;
  localparam int unsigned DEPTH = RING_MACRO_DEPTH;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned RING_GROUP = N_MODULES;
  localparam int unsigned TIMER_GROUP = N_MODULES + 1;
  localparam int unsigned GROUPS = N_MODULES + 2;
  localparam int unsigned CLOSE_CROSSING = 20;  // before-start copy of the close pair
  localparam int unsigned MARK_PHASE = RING_SUBROWS;
  localparam int unsigned CUT_FIRST = 40;  // crossing of the first directed relock
  localparam int unsigned CUT_SPACING = 30;
  localparam int unsigned CUT_PLANS = 5;  // phases 1, 2, 3, one past the writes, before start
  localparam int unsigned DIRECTED_END = CUT_FIRST + CUT_PLANS * CUT_SPACING;
  localparam int unsigned MARK_BX_COPY = 12;  // crossings after the cut row, copy of X = a
  localparam int unsigned MARK_ROW_COPY = 20;  // crossings after the cut row, copy of a_0 = a

  // DESIGN
  logic clk;
  logic rst_n;
  logic strobe;
  logic [N_MODULES-1:0] mod_valid;
  logic [N_MODULES-1:0][LINK_W-1:0] mod_data;
  logic [N_MODULES-1:0] realign;
  logic [COUNT_W-1:0] lock_count;
  logic [COUNT_W-1:0] unlock_count;
  logic [START_W-1:0] start_count;
  logic copy_start;
  evb_copy_t copy;
  evb_mod_cfg_t [N_MODULES-1:0] mod_cfg;

  logic run;
  logic [PHASE_W-1:0] phase;
  crossing_t crossing;
  bx_t bx;
  logic flush;
  logic timer_seu;
  evb_row_t [N_MODULES-1:0] row;
  bx_t row_bx;
  logic [N_MODULES-1:0] locked;
  logic [N_MODULES-1:0] crc_err;
  logic [N_MODULES-1:0] lock_loss;
  logic [N_MODULES-1:0] input_seu;
  logic result_valid;
  evb_copy_t result_copy;
  logic result_cut;
  bx_t event_bx;
  logic bx_bad;
  evb_result_t [N_MODULES-1:0] result;
  logic [RING_COUNT_W-1:0] ring_corr;
  logic [RING_COUNT_W-1:0] ring_uncorr;
  logic [N_MODULES-1:0] bx_mismatch;
  logic relock_cut;
  logic ring_seu;

  vae_timer u_timer (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_bx_strobe (strobe),
      .i_bcr       (1'b0),
      .i_bcr_delay ('0),
      .o_run       (run),
      .o_phase     (phase),
      .o_crossing  (crossing),
      .o_bx        (bx),
      .o_flush     (flush),
      .o_strobe_err(),
      .o_seu       (timer_seu)
  );

  vae_evb_input #(
      .N_MODULES(N_MODULES)
  ) u_input (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_run         (run),
      .i_phase       (phase),
      .i_bx          (bx),
      .i_mod_valid   (mod_valid),
      .i_mod_data    (mod_data),
      .i_realign     (realign),
      .i_lock_count  (lock_count),
      .i_unlock_count(unlock_count),
      .o_row         (row),
      .o_row_bx      (row_bx),
      .o_locked      (locked),
      .o_crc_err     (crc_err),
      .o_lock_loss   (lock_loss),
      .o_seu         (input_seu)
  );

  vae_evb_ring #(
      .N_MODULES(N_MODULES)
  ) u_ring (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_run         (run),
      .i_phase       (phase),
      .i_crossing    (crossing),
      .i_flush       (flush),
      .i_start_count (start_count),
      .i_row         (row),
      .i_row_bx      (row_bx),
      .i_copy_start  (copy_start),
      .i_copy        (copy),
      .i_mod_cfg     (mod_cfg),
      .o_result_valid(result_valid),
      .o_result_copy (result_copy),
      .o_result_cut  (result_cut),
      .o_event_bx    (event_bx),
      .o_bx_bad      (bx_bad),
      .o_result      (result),
      .o_ring_corr   (ring_corr),
      .o_ring_uncorr (ring_uncorr),
      .o_bx_mismatch (bx_mismatch),
      .o_relock_cut  (relock_cut),
      .o_seu         (ring_seu)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RUN SETTINGS
  int cycles = 40000;
  int reset_at = 20000;
  int copy_percent = 40;
  int upset_percent = 3;
  int max_latency = 60;
  int errors = 0;
  int cycle = 0;

  // coverage of the cases the checks went through
  int copies_checked = 0;
  int copies_cut = 0;
  int copies_before = 0;
  int rows_checked = 0;
  int count_stale = 0;
  int count_tag = 0;
  int count_dbe = 0;
  int count_corr = 0;
  int count_bad_bx = 0;
  int count_mismatch = 0;
  int count_data = 0;
  int count_cut_writes = 0;
  int marks_at_phase[RING_SUBROWS];
  int copies_cut_at_start = 0;
  int copies_kept_at_relock = 0;
  int copies_before_at_cut = 0;
  int count_mark_stale = 0;
  int count_mark_bad_bx = 0;
  int count_mark_sbe = 0;
  int count_tag_sbe = 0;
  int count_tag_dbe = 0;
  int close_pairs = 0;
  int relocks = 0;
  int frames_stored = 0;
  int upsets = 0;
  int crc_errors = 0;
  int lock_losses = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, what);
  endtask

  // SECDED REFERENCE
  function automatic logic [CHECK_W-1:0] check_bits(input logic [WORD_W-1:0] data);
    logic [CHECK_W-1:0] check;
    check = '0;
    for (int b = 0; b < WORD_W; b++) if (data[b]) check = check ^ SECDED_COLUMN[b];
    return check;
  endfunction

  function automatic logic [CODEWORD_W-1:0] encode(input logic [WORD_W-1:0] data);
    return {check_bits(data), data};
  endfunction

  // returns 0 clean, 1 corrected, 2 uncorrectable
  function automatic int decode(input logic [CODEWORD_W-1:0] word, output logic [WORD_W-1:0] data);
    logic [CHECK_W-1:0] syndrome;
    data = word[WORD_W-1:0];
    syndrome = word[CODEWORD_W-1:WORD_W] ^ check_bits(data);
    if (syndrome == '0) return 0;
    for (int b = 0; b < WORD_W; b++) begin
      if (syndrome == SECDED_COLUMN[b]) begin
        data[b] = ~data[b];
        return 1;
      end
    end
    if ($countones(syndrome) == 1) return 1;
    return 2;
  endfunction

  // RAM SHADOW
  logic [CODEWORD_W-1:0] shadow[MACROS][DEPTH];
  int unsigned inject_addr[MACROS][$];
  int write_cycle[HISTORY];
  int unsigned write_addr[HISTORY];

  // cut mark of the model, due in mark_cycle at word mark_addr of every module's macro 2
  int mark_cycle = -100;
  int mark_abs;
  int mark_phase;
  int unsigned mark_addr;
  logic [CODEWORD_W-1:0] mark_old[MACROS];

  for (genvar j = 0; j < MACROS; j++) begin : g_hook
    initial begin
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic [CODEWORD_W-1:0] word;
        word = encode($urandom);
        if ($urandom_range(15) == 0) word = CODEWORD_W'({$urandom, $urandom});
        shadow[j][a] = word;
        u_ring.g_macro[j].u_ram.mem_r[a] = word;
      end
    end

    always @(negedge clk) begin
      int slot;
      while (inject_addr[j].size() != 0) begin
        int unsigned a;
        a = inject_addr[j].pop_front();
        u_ring.g_macro[j].u_ram.mem_r[a] = shadow[j][a];
      end
      // The cut row's word 11 must keep its old word until the mark is written in cycle F + 4.
      if (j % RING_COLUMNS == 2 && cycle == mark_cycle - 4) begin
        mark_old[j] = u_ring.g_macro[j].u_ram.mem_r[mark_addr];
      end else if (j % RING_COLUMNS == 2 && cycle > mark_cycle - 4 && cycle <= mark_cycle
          && u_ring.g_macro[j].u_ram.mem_r[mark_addr] != mark_old[j]) begin
        fail($sformatf("macro %0d word %0d written before the cut mark cycle %0d", j, mark_addr,
                       mark_cycle));
      end
      slot = (cycle + HISTORY - 1) % HISTORY;
      if (write_cycle[slot] == cycle - 1
          && u_ring.g_macro[j].u_ram.mem_r[write_addr[slot]] != shadow[j][write_addr[slot]])
        fail($sformatf(
             "macro %0d word %0d holds %h, expected %h",
             j,
             write_addr[slot],
             u_ring.g_macro[j].u_ram.mem_r[write_addr[slot]],
             shadow[j][write_addr[slot]]
             ));
    end
  end

  task automatic poke(input int unsigned j, input int unsigned a,
                      input logic [CODEWORD_W-1:0] word);
    shadow[j][a] = word;
    inject_addr[j].push_back(a);
  endtask

  // TIMER MODEL
  bit t_run;
  int t_phase;
  int t_abs;  // crossings since the start, not wrapped
  bit t_flush;
  int wrong_count;
  int wrong_phase;
  int relock_plan_phase = 0;
  int relock_plan_left = 0;
  bit close_pending = 0;
  int close_runs = 0;
  bit cut_pending = 0;
  int cut_plan = 0;
  int marked_abs = -1;  // row crossing cut by the last directed relock
  bit write_open = 0;  // row write with sub-rows still to come
  int open_phase = 0;  // phase that a relock boundary in the next cycle replaces
  bit cut_now = 0;  // relock boundary that cuts a row write
  bit skip_injections = 0;

  function automatic crossing_t t_crossing();
    return CROSS_W'(t_abs);
  endfunction

  function automatic bx_t bx_of(input int abs_crossing);
    return BX_W'(abs_crossing % (BX_MAX + 1));
  endfunction

  task automatic timer_step(input bit strobe_in);
    t_flush = 0;
    if (!t_run) begin
      if (strobe_in) begin
        t_run = 1;
        t_phase = 0;
        t_abs = 0;
        wrong_count = 0;
      end
      return;
    end
    t_phase++;
    if (t_phase == PHASES) begin
      t_phase = 0;
      t_abs++;
    end
    if (strobe_in && t_phase != 0) begin
      if (wrong_count > 0 && wrong_phase == t_phase) wrong_count++;
      else begin
        wrong_count = 1;
        wrong_phase = t_phase;
      end
      if (wrong_count == 3) begin
        t_phase = 0;
        t_abs++;
        t_flush = 1;
        wrong_count = 0;
      end
    end else if (strobe_in) begin
      wrong_count = 0;
    end
  endtask

  // LINK FRAMES
  function automatic logic [CRC_W-1:0] crc8(input logic [FRAME_WORDS*LINK_W-1:0] frame);
    logic [CRC_W-1:0] crc;
    crc = '0;
    for (int b = 383; b >= 0; b--) begin
      if (b < 344 && b >= 336) continue;
      crc = {crc[CRC_W-2:0], 1'b0} ^ ((crc[CRC_W-1] ^ frame[b]) ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  logic [LINK_W-1:0] gen_words[N_MODULES][FRAME_WORDS];
  int gen_index[N_MODULES];
  int gen_length[N_MODULES];
  int quiet[N_MODULES];
  int true_delay[N_MODULES];

  task automatic new_frame(input int m);
    logic [FRAME_WORDS*LINK_W-1:0] frame;
    int kind;
    bit clash;
    kind = $urandom_range(99);
    if (kind < 3) begin
      // a lone word without the sync pattern
      frame[383-:64] = {$urandom, $urandom};
      if (frame[383-:16] == SYNC_PATTERN) frame[383] = ~frame[383];
      gen_words[m][0] = frame[383-:64];
      gen_length[m] = 1;
      gen_index[m] = 0;
      return;
    end
    do begin
      int target;
      for (int b = 0; b < CODE_BITS; b += 32) frame[b+:32] = $urandom;
      if ($urandom_range(9) == 0) frame[CODE_BITS-1:0] = '0;
      target = t_abs + ((t_phase + 6 > 8) ? 1 : 0) + 1 + true_delay[m];
      frame[383-:16] = SYNC_PATTERN;
      frame[367-:12] = $urandom_range(7) == 0 ? BX_W'($urandom_range(BX_MAX)) : bx_of(target);
      frame[355-:12] = 12'($urandom);
      clash = 0;
      for (int w = 1; w < FRAME_WORDS; w++) clash |= frame[383-64*w-:16] == SYNC_PATTERN;
    end while (clash);
    frame[343-:8] = crc8(frame);
    if (kind < 10) frame[343-:8] = frame[343-:8] ^ 8'(1 + $urandom_range(254));
    else if (kind < 14) frame[383-:16] = frame[383-:16] ^ 16'(1 + $urandom_range(65534));
    for (int w = 0; w < FRAME_WORDS; w++) gen_words[m][w] = frame[383-64*w-:64];
    gen_length[m] = FRAME_WORDS;
    gen_index[m]  = 0;
  endtask

  task automatic drive_links();
    for (int m = 0; m < N_MODULES; m++) begin
      mod_valid[m] = 1'b0;
      mod_data[m]  = {$urandom, $urandom};
      if (quiet[m] > 0) begin
        quiet[m]--;
        continue;
      end
      if (gen_index[m] >= gen_length[m]) begin
        if ($urandom_range(999) == 0) begin
          quiet[m] = $urandom_range(200, 20);
          continue;
        end
        if ($urandom_range(99) < 25) new_frame(m);
      end
      if (gen_index[m] < gen_length[m] && $urandom_range(99) < 85) begin
        mod_valid[m] = 1'b1;
        mod_data[m]  = gen_words[m][gen_index[m]];
        gen_index[m]++;
      end
    end
  endtask

  // ALIGNER AND ROW MODEL
  typedef struct {
    bit present;
    bit locked;
    bx_t frame_bx;
    logic [CODE_BITS-1:0] codes;  // C, cell 0 in the top bits
  } row_model_t;

  bit a_locked[N_MODULES];
  bit a_crc_err[N_MODULES];
  bit a_lock_loss[N_MODULES];
  bit locked_before[N_MODULES];
  bit crc_err_before[N_MODULES];
  bit lock_loss_before[N_MODULES];
  int a_index[N_MODULES];
  int a_streak[N_MODULES];
  logic [LINK_W-1:0] a_words[N_MODULES][FRAME_WORDS];
  row_model_t capture_model[N_MODULES];
  row_model_t write_model[N_MODULES];
  bx_t write_bx;
  bx_t current_bx;

  function automatic int limit(input logic [COUNT_W-1:0] count);
    return count == 0 ? 1 : int'(count);
  endfunction

  task automatic align_word(input int m);
    logic [FRAME_WORDS*LINK_W-1:0] frame;
    bit good;
    a_crc_err[m]   = 0;
    a_lock_loss[m] = 0;
    if (realign[m]) begin
      a_locked[m] = 0;
      a_index[m] = 0;
      a_streak[m] = 0;
      a_lock_loss[m] = 1;
      return;
    end
    if (!mod_valid[m]) return;
    if (a_index[m] == 0) begin
      if (!a_locked[m] && mod_data[m][63:48] != SYNC_PATTERN) return;
    end
    a_words[m][a_index[m]] = mod_data[m];
    a_index[m]++;
    if (a_index[m] < FRAME_WORDS) return;
    a_index[m] = 0;
    for (int w = 0; w < FRAME_WORDS; w++) frame[383-64*w-:64] = a_words[m][w];
    good = frame[383-:16] == SYNC_PATTERN && crc8(frame) == frame[343-:8];
    if (a_locked[m]) begin
      if (good) a_streak[m] = 0;
      else begin
        a_crc_err[m] = 1;
        a_streak[m]  = a_streak[m] < 15 ? a_streak[m] + 1 : 15;
        if (a_streak[m] >= limit(unlock_count)) begin
          a_locked[m] = 0;
          a_streak[m] = 0;
          a_lock_loss[m] = 1;
        end
      end
    end else if (!good) begin
      a_streak[m] = 0;
    end else begin
      a_streak[m] = a_streak[m] < 15 ? a_streak[m] + 1 : 15;
      if (a_streak[m] >= limit(lock_count)) begin
        a_locked[m] = 1;
        a_streak[m] = 0;
      end
    end
    if (good && a_locked[m] && t_run) begin
      capture_model[m].present = 1;
      capture_model[m].frame_bx = frame[367-:12];
      capture_model[m].codes = frame[CODE_BITS-1:0];
      frames_stored++;
    end
  endtask

  function automatic logic [WORD_W-1:0] row_word(input int m, input int w, input int arrival);
    row_model_t r;
    r = write_model[m];
    if (w < 10) return r.codes[CODE_BITS-1-32*w-:32];
    if (w == 10) return {r.codes[15:0], r.frame_bx, r.present, r.locked, 2'b00};
    return {7'(CROSS_W'(arrival) >> 9), 1'b0, 12'd0, write_bx};
  endfunction

  function automatic logic [WORD_W-1:0] mark_word(input int arrival);
    return {7'(CROSS_W'(arrival) >> 9), 1'b1, 24'd0};
  endfunction

  // COPIES
  typedef struct {
    int start;
    evb_copy_t copy;
    evb_mod_cfg_t cfg[N_MODULES];
    bit cut;
    bit ready;
    bx_t event_bx;
    bit bx_bad;
    evb_flags_t flags[N_MODULES];
    bx_t frame_bx[N_MODULES];
    logic [CODE_BITS-1:0] codes[N_MODULES];
    int corr;
    int uncorr;
    logic [N_MODULES-1:0] mismatch;
  } copy_model_t;

  copy_model_t copies[$];
  int forced_latency = -1;
  int bad_tags = 0;

  // flips bits of one word, or rewrites it with a valid codeword of other data
  task automatic inject(input int unsigned j, input int unsigned a, input bit tag_word);
    logic [CODEWORD_W-1:0] word;
    logic [WORD_W-1:0] data;
    int kind;
    int first;
    int second;
    word   = shadow[j][a];
    kind   = $urandom_range(9);
    first  = $urandom_range(CODEWORD_W - 1);
    second = (first + 1 + $urandom_range(CODEWORD_W - 2)) % CODEWORD_W;
    if (kind < 4) word[first] = ~word[first];
    else if (kind < 7) begin
      word[first]  = ~word[first];
      word[second] = ~word[second];
    end else begin
      void'(decode(word, data));
      if (tag_word) data[31:25] = data[31:25] ^ 7'(1 + $urandom_range(126));
      else data[$urandom_range(31)] = ~data[$urandom_range(31)];
      word = encode(data);
    end
    poke(j, a, word);
  endtask

  // word 11 of row X with a wrong tag, then one or two flipped bits below the tag field
  task automatic inject_bad_tag(input int unsigned a, input int flipped);
    logic [CODEWORD_W-1:0] word;
    logic [WORD_W-1:0] data;
    int first;
    int second;
    void'(decode(shadow[2][a], data));
    data[31:25] = data[31:25] ^ 7'(1 + $urandom_range(126));
    word = encode(data);
    first = $urandom_range(24);
    second = (first + 1 + $urandom_range(23)) % 25;
    word[first] = ~word[first];
    if (flipped == 2) word[second] = ~word[second];
    poke(2, a, word);
  endtask

  task automatic start_copy();
    copy_model_t c;
    int c_abs;
    int latency;
    c_abs = t_abs - 1;
    latency = $urandom_range(9) == 0 ? $urandom_range(L1_LAT_MAX, L1_LAT_MIN) :
        $urandom_range(max_latency, L1_LAT_MIN);
    if (forced_latency >= 0) latency = forced_latency;
    c.start = cycle;
    c.copy.event_number = EVENT_W'({$urandom});
    c.copy.miss = MISS_W'($urandom);
    c.copy.slot = EVB_SLOT_W'($urandom);
    c.copy.latency = L1_LAT_W'(latency);
    c.copy.x = CROSS_W'(c_abs - latency);
    c.copy.start_count = START_W'(c_abs > 1023 ? 1023 : c_abs);
    c.copy.before_start = c.copy.start_count < START_W'(latency);
    for (int m = 0; m < N_MODULES; m++) c.cfg[m] = mod_cfg[m];
    // A relock boundary that cuts a row write also cuts the copy that starts there.
    c.cut = cut_now && !c.copy.before_start;
    if (c.cut) copies_cut_at_start++;
    if (t_flush && !cut_now && !c.copy.before_start) copies_kept_at_relock++;
    if (cut_now && c.copy.before_start) copies_before_at_cut++;
    c.ready = 0;
    copy = c.copy;
    copy_start = 1'b1;
    if (copies.size() != 0 && copies[$].copy.before_start && cycle - copies[$].start < PHASES)
      close_pairs++;
    if (skip_injections) begin
      copies.push_back(c);
      return;
    end
    if (!c.copy.before_start && $urandom_range(11) == 0) begin
      bad_tags++;
      inject_bad_tag(4 * (32'(c.copy.x) % RING_ROWS) + 3, 1 + bad_tags % 2);
    end
    if (!c.copy.before_start) begin
      int flips;
      flips = $urandom_range(3) == 0 ? $urandom_range(3, 1) : 0;
      for (int f = 0; f < flips; f++) begin
        int m;
        int w;
        int unsigned r;
        m = $urandom_range(N_MODULES);
        w = $urandom_range(RING_MOD_WORDS - 1);
        if (m == N_MODULES) begin
          r = 32'(c.copy.x) % RING_ROWS;
          inject(2, 4 * r + 3, 1);
        end else begin
          r = 32'(CROSS_W'(32'(c.copy.x) - 1 - 32'(c.cfg[m].delay))) % RING_ROWS;
          inject(3 * m + w % 3, 4 * r + w / 3, w == RING_TAG_WORD);
        end
      end
    end
    copies.push_back(c);
  endtask

  // expected result from the shadow, taken after the reads and before a later copy flips bits
  task automatic expect_copy(inout copy_model_t c);
    logic [WORD_W-1:0] data;
    int status;
    crossing_t x;
    x = c.copy.x;
    c.corr = 0;
    c.uncorr = 0;
    c.mismatch = '0;
    c.event_bx = '0;
    c.bx_bad = 0;
    for (int m = 0; m < N_MODULES; m++) begin
      c.flags[m] = '0;
      c.frame_bx[m] = '0;
      c.codes[m] = '0;
    end
    if (c.cut) return;
    if (c.copy.before_start) begin
      for (int m = 0; m < N_MODULES; m++) c.flags[m].no_frame = 1;
      return;
    end

    // A tag mismatch or a cut mark counts nothing, and a double-bit error counts whatever the
    // tag bits hold.
    status = decode(shadow[2][4*(32'(x)%RING_ROWS)+3], data);
    c.bx_bad = status == 2 || data[31:25] != x[15:9] || data[24];
    if (status != 2 && data[24]) count_mark_bad_bx++;
    if (status == 1 && data[24]) count_mark_sbe++;
    c.event_bx = c.bx_bad ? '0 : data[11:0];
    c.corr += status == 1 && !c.bx_bad;
    c.uncorr += status == 2;
    if (c.bx_bad) count_bad_bx++;
    if (shadow[2][4*(32'(x)%RING_ROWS)+3][31:25] != x[15:9]) begin
      if (status == 1 && data[31:25] != x[15:9]) count_tag_sbe++;
      if (status == 2) count_tag_dbe++;
    end

    for (int m = 0; m < N_MODULES; m++) begin
      logic [WORD_W-1:0] words[RING_MOD_WORDS];
      int state[RING_MOD_WORDS];
      crossing_t a;
      bit enabled;
      bit any_dbe;
      bit any_sbe;
      bit present;
      logic [CODE_BITS-1:0] vector;
      a = x - 1 - CROSS_W'(c.cfg[m].delay);
      enabled = c.cfg[m].mode != EVB_OFF;
      any_dbe = 0;
      any_sbe = 0;
      for (int w = 0; w < RING_MOD_WORDS; w++) begin
        state[w] = decode(shadow[3*m+w%3][4*(32'(a)%RING_ROWS)+w/3], words[w]);
        if (w < RING_TAG_WORD && state[w] == 2) any_dbe = 1;
        if (state[w] == 1) any_sbe = 1;
      end
      for (int w = 0; w < 10; w++) vector[CODE_BITS-1-32*w-:32] = words[w];
      vector[15:0] = words[10][31:16];
      c.codes[m] = vector;
      present = words[10][3];
      if (32'(c.copy.start_count) < 32'(c.copy.latency) + 1 + 32'(c.cfg[m].delay)) begin
        c.flags[m].no_frame = 1;
        c.flags[m].stale = 1;
        count_stale++;
      end else if (state[11] == 2) begin
        c.flags[m].dbe = 1;
        c.uncorr += enabled;
        count_dbe++;
      end else if (words[11][31:25] != a[15:9] || words[11][24]) begin
        c.flags[m].no_frame = 1;
        c.flags[m].stale = 1;
        count_tag++;
        if (enabled && words[11][31:25] == a[15:9]) count_mark_stale++;
      end else if (any_dbe) begin
        c.flags[m].dbe = 1;
        c.uncorr += enabled;
        count_dbe++;
      end else begin
        if (any_sbe) begin
          c.corr += enabled;
          count_corr++;
        end
        c.flags[m].no_frame = !present;
        c.flags[m].unlocked = !words[10][2];
        if (present) begin
          c.frame_bx[m] = words[10][15:4];
          if (words[10][15:4] != c.event_bx) c.flags[m].bx_mismatch = 1;
        end
      end
      if (c.bx_bad) c.flags[m].bx_mismatch = 1;
      c.mismatch[m] = enabled && c.flags[m].bx_mismatch;
      if (c.flags[m].bx_mismatch) count_mismatch++;
      if (c.flags[m] == '0) count_data++;
      rows_checked++;
    end
  endtask

  task automatic check_outputs();
    bit due;
    copy_model_t c;
    due = copies.size() != 0 && copies[0].start + T_RESULT == cycle;
    if (!due) begin
      if (result_valid) fail("result without a copy");
      if (ring_corr != 0 || ring_uncorr != 0 || bx_mismatch != 0 || relock_cut)
        fail("counts outside a result cycle");
      return;
    end
    c = copies.pop_front();
    if (!c.ready) fail("expected result was not prepared");
    copies_checked++;
    if (c.cut) copies_cut++;
    if (c.copy.before_start) copies_before++;
    if (!result_valid) begin
      fail($sformatf("result of the copy from cycle %0d missing", c.start));
      return;
    end
    if (result_copy != c.copy) fail($sformatf("copy %p, expected %p", result_copy, c.copy));
    if (result_cut != c.cut || relock_cut != c.cut)
      fail($sformatf("cut %0b %0b, expected %0b", result_cut, relock_cut, c.cut));
    if (c.cut) begin
      if (ring_corr != 0 || ring_uncorr != 0 || bx_mismatch != 0) fail("counts of a cut copy");
      return;
    end
    if (event_bx != c.event_bx || bx_bad != c.bx_bad)
      fail($sformatf(
           "event BX %h bad %0b, expected %h bad %0b", event_bx, bx_bad, c.event_bx, c.bx_bad));
    if (32'(ring_corr) != c.corr || 32'(ring_uncorr) != c.uncorr)
      fail($sformatf(
           "corrected %0d uncorrectable %0d, expected %0d %0d",
           ring_corr,
           ring_uncorr,
           c.corr,
           c.uncorr
           ));
    if (bx_mismatch != c.mismatch)
      fail($sformatf("BX mismatch %b, expected %b", bx_mismatch, c.mismatch));
    for (int m = 0; m < N_MODULES; m++) begin
      logic [CODE_BITS-1:0] vector;
      if (c.cfg[m].mode == EVB_OFF) continue;
      if (result[m].flags != c.flags[m] || result[m].frame_bx != c.frame_bx[m])
        fail($sformatf(
             "module %0d flags %b BX %h, expected %b %h (copy from cycle %0d)",
             m,
             result[m].flags,
             result[m].frame_bx,
             c.flags[m],
             c.frame_bx[m],
             c.start
             ));
      for (int n = 0; n < CELLS; n++) vector[CODE_BITS-1-CODE_W*n-:CODE_W] = result[m].codes[n];
      if (c.flags[m] == '0 && vector != c.codes[m]) fail($sformatf("module %0d codes differ", m));
    end
  endtask

  // UPSETS
  // Each bound hook is sorted by its instance name into the group whose SEU flag it must raise.
  int hook_group[$];
  int hook_hits[$];  // three bits a hook, one per copy
  int upset_group;

  function automatic bit starts_with(input string text, input string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  task automatic sort_hooks();
    if (vae_tb_pkg::upset_count == 0) fail("no upset hook is bound to a vae_tmr_reg");
    for (int unsigned h = 0; h < vae_tb_pkg::upset_count; h++) begin
      string name;
      int group;
      name  = vae_tb_pkg::upset_name[h];
      group = -1;
      for (int m = 0; m < N_MODULES; m++) begin
        if (starts_with(name, $sformatf("tb_evb_ring.u_input.g_module[%0d].", m))) group = m;
      end
      if (starts_with(name, "tb_evb_ring.u_ring.")) group = RING_GROUP;
      if (starts_with(name, "tb_evb_ring.u_timer.")) group = TIMER_GROUP;
      if (group < 0) fail($sformatf("upset hook %s is outside the timer, input and ring", name));
      hook_group.push_back(group);
      hook_hits.push_back(0);
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (!(g inside {hook_group})) fail($sformatf("SEU group %0d has no triplicated register", g));
    end
  endtask

  // The flip lands just after the edge, so the group flag must be high for the rest of this
  // cycle. The register repairs the copy at the next edge.
  task automatic upset();
    int unsigned h;
    h = $urandom_range(vae_tb_pkg::upset_count - 1);
    vae_tb_pkg::upset_target = int'(h);
    vae_tb_pkg::upset_copy = $urandom_range(2);
    vae_tb_pkg::upset_bit = $urandom_range(vae_tb_pkg::upset_width[h] - 1);
    vae_tb_pkg::upset_request++;
    hook_hits[h] |= 1 << vae_tb_pkg::upset_copy;
    upset_group = hook_group[h];
    upsets++;
  endtask

  task automatic check_upsets();
    if (int'(vae_tb_pkg::upset_done) != upsets)
      fail($sformatf("hooks applied %0d of %0d upsets", vae_tb_pkg::upset_done, upsets));
    foreach (hook_hits[h]) begin
      if (hook_hits[h] != 7)
        fail($sformatf(
             "upset hook %s missed copies %b", vae_tb_pkg::upset_name[h], 3'(~hook_hits[h])));
    end
  endtask

  // MAIN LOOP
  task automatic reset_models();
    t_run = 0;
    t_phase = 0;
    t_abs = 0;
    t_flush = 0;
    wrong_count = 0;
    relock_plan_left = 0;
    close_pending = 0;
    cut_pending = 0;
    marked_abs = -1;
    write_open = 0;
    cut_now = 0;
    mark_cycle = -100;
    copies.delete();
    for (int m = 0; m < N_MODULES; m++) begin
      a_locked[m] = 0;
      a_crc_err[m] = 0;
      a_lock_loss[m] = 0;
      a_index[m] = 0;
      a_streak[m] = 0;
      capture_model[m].present = 0;
    end
  endtask

  initial begin
    int seed_cycles;
    int start_delay;
    if ($value$plusargs("cycles=%d", seed_cycles)) cycles = seed_cycles;
    if ($value$plusargs("reset_at=%d", seed_cycles)) reset_at = seed_cycles;
    if ($value$plusargs("copy_percent=%d", seed_cycles)) copy_percent = seed_cycles;
    if ($value$plusargs("max_latency=%d", seed_cycles)) max_latency = seed_cycles;
    if ($value$plusargs("upset_percent=%d", seed_cycles)) upset_percent = seed_cycles;
    for (int h = 0; h < HISTORY; h++) write_cycle[h] = -10;
    for (int m = 0; m < N_MODULES; m++) begin
      true_delay[m] = $urandom_range(DELAY_MAX);
      gen_index[m] = 0;
      gen_length[m] = 0;
      quiet[m] = 0;
    end
    lock_count = COUNT_W'($urandom_range(3));
    unlock_count = COUNT_W'($urandom_range(3));
    rst_n = 1'b0;
    strobe = 1'b0;
    mod_valid = '0;
    mod_data = '0;
    realign = '0;
    copy_start = 1'b0;
    copy = '0;
    mod_cfg = '0;
    start_count = '0;
    reset_models();
    start_delay = 5;

    while (cycle < cycles) begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle == 1) sort_hooks();

      // RESET
      if (cycle == reset_at || cycle == reset_at + 1) begin
        rst_n = 1'b0;
        reset_models();
        start_delay = $urandom_range(12, 2);
      end else if (cycle < 3) rst_n = 1'b0;
      else rst_n = 1'b1;

      // STROBES
      strobe = 1'b0;
      if (rst_n && !t_run) begin
        if (start_delay > 0) start_delay--;
        else strobe = 1'b1;
      end else if (rst_n) begin
        int next_phase;
        next_phase = (t_phase + 1) % PHASES;
        // A relock lands inside crossing CLOSE_CROSSING, so the copy at its boundary is followed
        // a few cycles later by a copy at the relock boundary.
        if (next_phase == 0 && t_abs + 3 == CLOSE_CROSSING) begin
          relock_plan_phase = close_runs == 0 ? 4 : $urandom_range(PHASES - 1, 1);
          relock_plan_left = 3;
          close_pending = 1;
          close_runs++;
        end else if (next_phase == 0 && t_abs + 3 >= CUT_FIRST && t_abs + 3 < DIRECTED_END
            && (t_abs + 3 - CUT_FIRST) % CUT_SPACING == 0) begin
          // Directed relocks in phases 1, 2 and 3 cut a row write, the fourth comes after the
          // writes, and the fifth cuts a write under a copy before the start.
          cut_plan = (t_abs + 3 - CUT_FIRST) / CUT_SPACING;
          if (cut_plan < RING_SUBROWS - 1) relock_plan_phase = cut_plan + 1;
          else if (cut_plan == RING_SUBROWS - 1)
            relock_plan_phase = $urandom_range(PHASES - 1, RING_SUBROWS);
          else relock_plan_phase = $urandom_range(RING_SUBROWS - 1, 1);
          relock_plan_left = 3;
          cut_pending = 1;
        end else if (relock_plan_left == 0 && next_phase == 0 && t_abs >= DIRECTED_END
            && $urandom_range(59) == 0) begin
          relock_plan_phase = $urandom_range(PHASES - 1, 1);
          relock_plan_left  = 3;
        end
        if (relock_plan_left > 0 && next_phase == relock_plan_phase) begin
          strobe = 1'b1;
          relock_plan_left--;
        end
      end
      if (rst_n) timer_step(strobe);
      if (t_flush) relocks++;

      // SETTINGS AND LINKS
      for (int m = 0; m < N_MODULES; m++) begin
        mod_cfg[m].mode = evb_mode_e'($urandom_range(99) < 15 ? 0 : $urandom_range(2, 1));
        mod_cfg[m].delay = $urandom_range(4) == 0 ? DELAY_W'($urandom_range(DELAY_MAX)) :
            DELAY_W'(true_delay[m]);
        realign[m] = rst_n && $urandom_range(2999) == 0;
      end
      drive_links();
      start_count = START_W'(t_run ? (t_abs > 1023 ? 1023 : t_abs) : 0);

      // ROW HANDOVER AND WRITES
      if (t_run && t_phase == 0) begin
        for (int m = 0; m < N_MODULES; m++) begin
          write_model[m] = capture_model[m];
          write_model[m].locked = a_locked[m];
          if (!write_model[m].present) begin
            write_model[m].frame_bx = '0;
            write_model[m].codes = '0;
          end
          capture_model[m].present = 0;
        end
        write_bx = current_bx;
      end
      current_bx = bx_of(t_abs);
      if (t_run && t_phase < RING_SUBROWS && t_abs >= 1) begin
        int unsigned a;
        a = 4 * ((t_abs - 1) % RING_ROWS) + t_phase;
        for (int m = 0; m < N_MODULES; m++) begin
          for (int column = 0; column < RING_COLUMNS; column++) begin
            shadow[3*m+column][a] = encode(row_word(m, 3 * t_phase + column, t_abs - 1));
          end
        end
        write_cycle[cycle%HISTORY] = cycle;
        write_addr[cycle%HISTORY]  = a;
      end

      // CUT MARK
      // At the relock boundary the model has moved to crossing a + 2 of the cut row a.
      cut_now = t_flush && write_open;
      if (cut_now) begin
        count_cut_writes++;
        mark_cycle = cycle + 4;
        mark_abs = t_abs - 2;
        mark_phase = open_phase;
        mark_addr = 4 * (mark_abs % RING_ROWS) + 3;
      end
      write_open = t_run && t_phase < RING_SUBROWS - 1 && t_abs >= 1;
      open_phase = t_phase + 1;
      if (cycle == mark_cycle) begin
        if (t_phase != MARK_PHASE) fail($sformatf("model: cut mark in phase %0d", t_phase));
        for (int m = 0; m < N_MODULES; m++) shadow[3*m+2][mark_addr] = encode(mark_word(mark_abs));
        write_cycle[cycle%HISTORY] = cycle;
        write_addr[cycle%HISTORY]  = mark_addr;
        marks_at_phase[mark_phase]++;
      end

      // COPIES
      copy_start = 1'b0;
      if (rst_n) begin
        foreach (copies[k]) begin
          if (t_flush && !copies[k].copy.before_start && cycle > copies[k].start
              && cycle <= copies[k].start + T_BX_READ)
            copies[k].cut = 1;
        end
      end
      // the close pair: before the start, then reading the ring from the relock boundary on
      if (rst_n && t_run && t_phase == 0 && close_pending && t_abs == CLOSE_CROSSING && !t_flush)
      begin
        forced_latency = $urandom_range(L1_LAT_MAX, CLOSE_CROSSING);
        start_copy();
      end else if (rst_n && t_run && t_phase == 0 && close_pending && t_flush) begin
        forced_latency = $urandom_range(CLOSE_CROSSING, L1_LAT_MIN);
        start_copy();
        close_pending = 0;
      end else if (rst_n && t_run && t_phase == 0 && cut_pending && t_flush) begin
        forced_latency = cut_plan == CUT_PLANS - 1 ? $urandom_range(L1_LAT_MAX, t_abs) :
            $urandom_range(CUT_FIRST, L1_LAT_MIN);
        start_copy();
        cut_pending = 0;
        marked_abs = cut_now ? t_abs - 2 : -1;
      end else if (rst_n && t_run && t_phase == 0 && marked_abs >= 0
          && t_abs == marked_abs + MARK_BX_COPY) begin
        // event BX from the marked row, with a corrected bit in it after the second cut
        forced_latency = t_abs - 1 - marked_abs;
        skip_injections = 1;
        start_copy();
        if (cut_plan == 1) begin
          int unsigned a;
          logic [CODEWORD_W-1:0] word;
          a = 4 * (marked_abs % RING_ROWS) + 3;
          word = shadow[2][a];
          word[$urandom_range(CODEWORD_W-1)] ^= 1'b1;
          poke(2, a, word);
        end
      end else if (rst_n && t_run && t_phase == 0 && marked_abs >= 0
          && t_abs == marked_abs + MARK_ROW_COPY) begin
        // module 0 reads the marked row
        mod_cfg[0].mode = EVB_ZS;
        forced_latency = t_abs - 2 - marked_abs - int'(mod_cfg[0].delay);
        skip_injections = 1;
        start_copy();
        marked_abs = -1;
      end else if (rst_n && t_run && t_phase == 0 && t_abs >= 1
          && $urandom_range(99) < copy_percent) begin
        start_copy();
      end
      forced_latency = -1;
      skip_injections = 0;

      // ALIGNERS
      for (int m = 0; m < N_MODULES; m++) begin
        locked_before[m] = a_locked[m];
        crc_err_before[m] = a_crc_err[m];
        lock_loss_before[m] = a_lock_loss[m];
        if (rst_n) align_word(m);
        crc_errors += a_crc_err[m];
        lock_losses += a_lock_loss[m];
      end

      // UPSETS
      upset_group = -1;
      if (rst_n && hook_group.size() != 0 && $urandom_range(99) < upset_percent) upset();

      #2;

      // CHECKS
      if (rst_n) begin
        if (run != t_run || (t_run && (32'(phase) != t_phase || crossing != t_crossing()
            || bx != bx_of(
                t_abs
            ) || flush != t_flush)))
          fail($sformatf(
               "timer %0b %0d %0d %0b, model %0b %0d %0d %0b",
               run,
               phase,
               crossing,
               flush,
               t_run,
               t_phase,
               t_abs,
               t_flush
               ));
        foreach (copies[k]) begin
          if (cycle == copies[k].start + T_BX_READ) begin
            expect_copy(copies[k]);
            copies[k].ready = 1;
          end
        end
        check_outputs();
      end
      if (rst_n) begin
        logic [GROUPS-1:0] seu_expected;
        seu_expected = '0;
        if (upset_group >= 0) seu_expected[upset_group] = 1'b1;
        if ({timer_seu, ring_seu, input_seu} != seu_expected)
          fail($sformatf(
               "SEU flags timer %0b ring %0b input %b, expected %b",
               timer_seu,
               ring_seu,
               input_seu,
               seu_expected
               ));
        for (int m = 0; m < N_MODULES; m++) begin
          if (locked[m] != locked_before[m])
            fail($sformatf("module %0d locked %0b, model %0b", m, locked[m], locked_before[m]));
          if (crc_err[m] != crc_err_before[m] || lock_loss[m] != lock_loss_before[m])
            fail($sformatf(
                 "module %0d CRC error %0b lock loss %0b, model %0b %0b",
                 m,
                 crc_err[m],
                 lock_loss[m],
                 crc_err_before[m],
                 lock_loss_before[m]
                 ));
        end
      end
    end

    $display("%0d cycles, %0d copies (%0d cut, %0d before start), %0d rows, %0d frames stored",
             cycle, copies_checked, copies_cut, copies_before, rows_checked, frames_stored);
    $display("stale %0d, tag %0d, dbe %0d, corrected %0d, bad BX %0d, mismatch %0d, data %0d",
             count_stale, count_tag, count_dbe, count_corr, count_bad_bx, count_mismatch,
             count_data);
    check_upsets();
    $display("%0d upsets over %0d hooks, %0d CRC errors, %0d lock losses", upsets,
             hook_group.size(), crc_errors, lock_losses);
    $display("%0d relocks, %0d cut row writes, %0d errors", relocks, count_cut_writes, errors);
    $display("bad event tags with one flip %0d, with two %0d, close pairs after a before-start copy %0d",
             count_tag_sbe, count_tag_dbe, close_pairs);
    $display("cut marks after relocks in phases 1 to 3: %0d %0d %0d", marks_at_phase[1],
             marks_at_phase[2], marks_at_phase[3]);
    $display("copies cut at their relock %0d, kept at a relock past the writes %0d",
             copies_cut_at_start, copies_kept_at_relock);
    $display("copies before the start at a cutting relock %0d", copies_before_at_cut);
    $display("marked rows stale %0d, marked event words %0d, with a corrected bit %0d",
             count_mark_stale, count_mark_bad_bx, count_mark_sbe);
    if (count_tag_sbe == 0 || count_tag_dbe == 0 || close_pairs == 0)
      fail("a directed case did not happen");
    if (marks_at_phase[1] == 0 || marks_at_phase[2] == 0 || marks_at_phase[3] == 0
        || copies_cut_at_start == 0 || copies_kept_at_relock == 0 || copies_before_at_cut == 0
        || count_mark_stale == 0 || count_mark_bad_bx == 0 || count_mark_sbe == 0)
      fail("a directed cut mark case did not happen");
    if (errors != 0 || copies_checked == 0 || count_data == 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
