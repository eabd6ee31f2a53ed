// Latency ring of the event buffer with its row checks.
module vae_evb_ring
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_run,
    input  logic         [     PHASE_W-1:0] i_phase,
    input  crossing_t                       i_crossing,
    input  logic                            i_flush,
    input  logic         [     START_W-1:0] i_start_count,
    input  evb_row_t     [   N_MODULES-1:0] i_row,
    input  bx_t                             i_row_bx,
    input  logic                            i_copy_start,    // boundary P1 of the copy
    input  evb_copy_t                       i_copy,
    input  evb_mod_cfg_t [   N_MODULES-1:0] i_mod_cfg,       // active settings at P1
    output logic                            o_result_valid,  // cycle P1 + T_RESULT
    output evb_copy_t                       o_result_copy,
    output logic                            o_result_cut,
    output bx_t                             o_event_bx,
    output logic                            o_bx_bad,
    output evb_result_t  [   N_MODULES-1:0] o_result,
    output logic         [RING_COUNT_W-1:0] o_ring_corr,
    output logic         [RING_COUNT_W-1:0] o_ring_uncorr,
    output logic         [   N_MODULES-1:0] o_bx_mismatch,
    output logic                            o_relock_cut,
    output logic                            o_seu
);

  localparam int unsigned MACROS = RING_COLUMNS * N_MODULES;
  localparam int unsigned SUB_W = $clog2(RING_SUBROWS);
  localparam int unsigned STEP_W = $clog2(T_RESULT + 1);
  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned T_READ_LAST = T_RING_READ + RING_SUBROWS - 1;
  localparam int unsigned T_CHECK = T_RESULT - 1;
  localparam int unsigned TAG_COLUMN = RING_TAG_WORD % RING_COLUMNS;
  localparam int unsigned EVENT_MACRO = TAG_COLUMN;
  localparam int unsigned TAG_SUBROW = RING_TAG_WORD / RING_COLUMNS;
  localparam int unsigned DATA_WORDS = RING_MOD_WORDS - 2;
  localparam int unsigned MARK_PHASE = RING_SUBROWS;  // first port cycle after the row writes

  // status word fields
  localparam int unsigned SW_BX_LSB = 4;
  localparam int unsigned SW_PRESENT_BIT = 3;
  localparam int unsigned SW_LOCKED_BIT = 2;
  localparam int unsigned SW_CODE_W = WORD_W - SW_BX_LSB - BX_W;

  // tag word fields
  localparam int unsigned TW_TAG_LSB = WORD_W - RING_TAG_W;
  localparam int unsigned TW_MARK_BIT = TW_TAG_LSB - 1;
  localparam int unsigned TW_ZERO_W = TW_MARK_BIT - BX_W;

  typedef logic [RING_ROW_W-1:0] row_t;
  typedef logic [RING_TAG_W-1:0] ring_tag_t;
  typedef logic [RING_MOD_WORDS-1:0][WORD_W-1:0] words_t;

  // CONTEXT TYPES
  // Two copies are in flight at most. Copies less than nine cycles apart need a relock at the later
  // start, and relocks come at least 19 cycles apart, so the next copy finds the first one done.
  typedef struct packed {
    logic active;
    logic [STEP_W-1:0] step;  // cycles since P1
    logic cut;
  } context_state_t;

  typedef struct packed {
    evb_copy_t copy;
    evb_mod_cfg_t [N_MODULES-1:0] mod_cfg;
  } context_info_t;

  // ROW WRITES
  crossing_t arrival;
  logic write;
  logic [SUB_W-1:0] write_sub;
  logic [RING_ADDR_W-1:0] write_addr;
  words_t [N_MODULES-1:0] row_words;

  assign arrival = i_crossing - 1'b1;

  // Crossing 0 has no row to write, and once the counter wraps the start count tells a later
  // crossing 0 apart from the first one.
  assign write = i_run && i_phase < PHASE_W'(RING_SUBROWS)
      && (i_crossing != '0 || i_start_count != '0);
  assign write_sub = SUB_W'(i_phase);
  assign write_addr = {row_t'(arrival), write_sub};

  always_comb begin
    for (int unsigned m = 0; m < N_MODULES; m++) begin
      logic [CODE_BITS-1:0] code_vector;
      for (int unsigned n = 0; n < CELLS; n++) begin
        code_vector[CODE_BITS-1-CODE_W*n-:CODE_W] = i_row[m].codes[n];
      end
      for (int unsigned w = 0; w < CODE_WORDS - 1; w++) begin
        row_words[m][w] = code_vector[CODE_BITS-1-WORD_W*w-:WORD_W];
      end
      row_words[m][RING_STATUS_WORD] = {
        code_vector[SW_CODE_W-1:0], i_row[m].frame_bx, i_row[m].present, i_row[m].locked, 2'b00
      };
      row_words[m][RING_TAG_WORD] = {
        ring_tag_t'(arrival >> RING_ROW_W), 1'b0, TW_ZERO_W'(0), i_row_bx
      };
    end
  end

  // CUT MARK
  typedef struct packed {
    logic open;  // row write with sub-rows still to come
    logic pending;
    crossing_t crossing;  // arrival crossing, held while the mark is pending
  } mark_state_t;

  mark_state_t mark_r;
  mark_state_t mark_nxt;
  logic cut_write;
  logic mark_write;
  logic [WORD_W-1:0] mark_word;
  logic mark_mismatch;

  // A relock boundary after sub-row 0, 1 or 2 leaves the row with words of an older crossing,
  // possibly of the run before a reset. Word 11 is rewritten with the mark in the first cycle
  // that the new crossing's row writes leave free.
  assign cut_write  = i_flush && mark_r.open;
  assign mark_write = mark_r.pending && i_run && i_phase == PHASE_W'(MARK_PHASE);
  assign mark_word  = {ring_tag_t'(mark_r.crossing >> RING_ROW_W), 1'b1, TW_MARK_BIT'(0)};

  always_comb begin
    mark_nxt.open = write && i_phase < PHASE_W'(RING_SUBROWS - 1);
    mark_nxt.pending = cut_write || (mark_r.pending && !mark_write);
    mark_nxt.crossing = mark_r.pending || cut_write ? mark_r.crossing : arrival;
  end

  vae_tmr_reg #(
      .WIDTH($bits(mark_state_t))
  ) u_mark (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (mark_nxt),
      .o_q       (mark_r),
      .o_mismatch(mark_mismatch)
  );

  // COPY CONTEXTS
  context_state_t [CONTEXTS-1:0] state_r;
  context_state_t [CONTEXTS-1:0] state_nxt;
  context_info_t [CONTEXTS-1:0] info_r;
  logic [CONTEXTS-1:0] free;
  logic [CONTEXTS-1:0] load;
  logic [CONTEXTS-1:0] reading;
  logic [CONTEXTS-1:0] checking;
  logic [CONTEXTS-1:0] finishing;
  logic [CONTEXTS-1:0][1:0] context_mismatch;

  for (genvar x = 0; x < CONTEXTS; x++) begin : g_context
    assign free[x] = !state_r[x].active || state_r[x].step == STEP_W'(T_RESULT);
  end

  // the first free context takes the copy
  assign load[0] = i_copy_start && free[0];
  assign load[1] = i_copy_start && !free[0];

  for (genvar x = 0; x < CONTEXTS; x++) begin : g_context_state
    logic in_window;

    assign in_window = state_r[x].step <= STEP_W'(T_BX_READ);

    always_comb begin
      state_nxt[x] = state_r[x];
      // The mark of a cut row write takes this copy's read cycle P1 + 4 on macro 2.
      if (load[x]) begin
        state_nxt[x].active = 1'b1;
        state_nxt[x].step = STEP_W'(1);
        state_nxt[x].cut = cut_write && !i_copy.before_start;
      end else if (state_r[x].active) begin
        state_nxt[x].active = state_r[x].step != STEP_W'(T_RESULT);
        state_nxt[x].step   = state_r[x].step + 1'b1;
        if (i_flush && in_window && !info_r[x].copy.before_start) state_nxt[x].cut = 1'b1;
      end
    end

    vae_tmr_reg #(
        .WIDTH($bits(context_state_t))
    ) u_state (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (state_nxt[x]),
        .o_q       (state_r[x]),
        .o_mismatch(context_mismatch[x][0])
    );

    vae_tmr_reg #(
        .WIDTH($bits(context_info_t))
    ) u_info (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (load[x]),
        .i_d       ({i_copy, i_mod_cfg}),
        .o_q       (info_r[x]),
        .o_mismatch(context_mismatch[x][1])
    );

    // A relock boundary stops the reads in its own cycle, where the row writes of the new
    // crossing begin.
    assign reading[x] = state_r[x].active && !state_r[x].cut && !i_flush
        && !info_r[x].copy.before_start && state_r[x].step >= STEP_W'(T_RING_READ)
        && in_window;
    assign checking[x] = state_r[x].active && state_r[x].step == STEP_W'(T_CHECK);
    assign finishing[x] = state_r[x].active && state_r[x].step == STEP_W'(T_RESULT);
  end

  // READ SELECT
  logic read_rows;
  logic read_event;
  logic [SUB_W-1:0] read_sub;
  row_t [N_MODULES-1:0] read_row;
  row_t event_row;

  always_comb begin
    read_rows  = 1'b0;
    read_event = 1'b0;
    read_sub   = '0;
    read_row   = '0;
    event_row  = '0;
    for (int unsigned x = 0; x < CONTEXTS; x++) begin
      if (reading[x]) begin
        read_rows  = state_r[x].step <= STEP_W'(T_READ_LAST);
        read_event = state_r[x].step == STEP_W'(T_BX_READ);
        read_sub   = SUB_W'(state_r[x].step - STEP_W'(T_RING_READ));
        event_row  = row_t'(info_r[x].copy.x);
        for (int unsigned m = 0; m < N_MODULES; m++) begin
          read_row[m] = row_t'(info_r[x].copy.x) - 1'b1 - row_t'(info_r[x].mod_cfg[m].delay);
        end
      end
    end
  end

  // READ PIPELINE
  logic rows_valid_r;
  logic event_valid_r;
  logic [SUB_W-1:0] rows_sub_r;
  logic pipe_mismatch;

  vae_tmr_reg #(
      .WIDTH(2 + SUB_W)
  ) u_pipe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({read_rows, read_event, read_sub}),
      .o_q       ({rows_valid_r, event_valid_r, rows_sub_r}),
      .o_mismatch(pipe_mismatch)
  );

  // RING MACROS
  logic [MACROS-1:0][WORD_W-1:0] read_data;
  logic [MACROS-1:0] read_sbe;
  logic [MACROS-1:0] read_dbe;
  logic [MACROS-1:0] read_enable;

  for (genvar j = 0; j < MACROS; j++) begin : g_macro
    localparam int unsigned MODULE = j / RING_COLUMNS;
    localparam int unsigned COLUMN = j % RING_COLUMNS;

    logic event_read;
    logic mark;
    logic ce;
    logic we;
    logic [RING_ADDR_W-1:0] addr;
    logic [WORD_W-1:0] wdata;
    logic [CODEWORD_W-1:0] wcode;
    logic [CODEWORD_W-1:0] rcode;

    assign event_read = read_event && j == EVENT_MACRO;
    assign mark = mark_write && COLUMN == TAG_COLUMN;
    assign read_enable[j] = read_rows || event_read;
    assign ce = write || mark || read_enable[j];
    assign we = write || mark;
    assign addr = write ? write_addr
        : mark ? {row_t'(mark_r.crossing), SUB_W'(TAG_SUBROW)}
        : event_read ? {event_row, SUB_W'(TAG_SUBROW)}
        : {read_row[MODULE], read_sub};
    assign wdata = mark ? mark_word : row_words[MODULE][RING_COLUMNS*write_sub+COLUMN];

    vae_secded_enc u_enc (
        .i_data    (wdata),
        .o_codeword(wcode)
    );

    vae_ram_1rw #(
        .WIDTH(CODEWORD_W),
        .DEPTH(RING_MACRO_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ce),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wcode),
        .o_rdata(rcode)
    );

    vae_secded_dec u_dec (
        .i_codeword(rcode),
        .o_data    (read_data[j]),
        .o_sbe     (read_sbe[j]),
        .o_dbe     (read_dbe[j])
    );
  end

  // ROW CAPTURE
  words_t [N_MODULES-1:0] words_r;
  logic [N_MODULES-1:0][RING_MOD_WORDS-1:0] sbe_r;
  logic [N_MODULES-1:0][RING_MOD_WORDS-1:0] dbe_r;

  always_ff @(posedge i_clk) begin
    if (rows_valid_r) begin
      for (int unsigned m = 0; m < N_MODULES; m++) begin
        for (int unsigned column = 0; column < RING_COLUMNS; column++) begin
          for (int unsigned sub = 0; sub < RING_SUBROWS; sub++) begin
            if (rows_sub_r == SUB_W'(sub)) begin
              words_r[m][RING_COLUMNS*sub+column] <= read_data[RING_COLUMNS*m+column];
              sbe_r[m][RING_COLUMNS*sub+column]   <= read_sbe[RING_COLUMNS*m+column];
              dbe_r[m][RING_COLUMNS*sub+column]   <= read_dbe[RING_COLUMNS*m+column];
            end
          end
        end
      end
    end
  end

  // CHECK CONTEXT
  logic check;
  logic check_cut;
  context_info_t check_info;

  always_comb begin
    check_cut  = 1'b0;
    check_info = '0;
    for (int unsigned x = 0; x < CONTEXTS; x++) begin
      if (checking[x]) begin
        check_cut  = state_r[x].cut;
        check_info = info_r[x];
      end
    end
  end

  assign check = |checking;

  // EVENT BX
  ring_tag_t event_tag;
  bx_t event_bx;
  logic event_mark;
  logic event_sbe;
  logic event_dbe;
  logic bx_bad;
  logic counted;

  assign event_tag = read_data[EVENT_MACRO][WORD_W-1-:RING_TAG_W];
  assign event_mark = read_data[EVENT_MACRO][TW_MARK_BIT];
  assign event_bx = read_data[EVENT_MACRO][BX_W-1:0];
  assign event_sbe = read_sbe[EVENT_MACRO];
  assign event_dbe = read_dbe[EVENT_MACRO];
  assign bx_bad = event_dbe || event_mark
      || event_tag != ring_tag_t'(check_info.copy.x >> RING_ROW_W);
  assign counted = check && !check_cut && !check_info.copy.before_start;

  // MODULE CHECKS
  evb_flags_t [N_MODULES-1:0] flags;
  bx_t [N_MODULES-1:0] frame_bx;
  logic [N_MODULES-1:0] module_corr;
  logic [N_MODULES-1:0] module_uncorr;
  logic [N_MODULES-1:0] module_mismatch;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_check
    crossing_t row_crossing;
    logic [START_W:0] written_since;
    logic stale;
    logic tag_dbe;
    logic tag_ok;
    logic good;
    logic data_dbe;
    logic any_sbe;
    logic present;
    logic locked;
    bx_t row_frame_bx;
    logic enabled;

    // a_m = X - 1 - d_m, and the row holds it only when S >= c - a_m = L + 1 + d_m
    assign row_crossing = check_info.copy.x - 1'b1 - CROSS_W'(check_info.mod_cfg[m].delay);
    assign written_since = (START_W + 1)'(check_info.copy.latency) + 1'b1
        + (START_W + 1)'(check_info.mod_cfg[m].delay);
    assign stale = (START_W + 1)'(check_info.copy.start_count) < written_since;

    assign tag_dbe = dbe_r[m][RING_TAG_WORD];
    assign tag_ok = words_r[m][RING_TAG_WORD][WORD_W-1-:RING_TAG_W]
        == ring_tag_t'(row_crossing >> RING_ROW_W) && !words_r[m][RING_TAG_WORD][TW_MARK_BIT];
    assign good = !stale && !tag_dbe && tag_ok;
    assign data_dbe = |dbe_r[m][RING_TAG_WORD-1:0];
    assign any_sbe = |sbe_r[m];
    assign present = words_r[m][RING_STATUS_WORD][SW_PRESENT_BIT];
    assign locked = words_r[m][RING_STATUS_WORD][SW_LOCKED_BIT];
    assign row_frame_bx = words_r[m][RING_STATUS_WORD][SW_BX_LSB+:BX_W];
    assign enabled = check_info.mod_cfg[m].mode != EVB_OFF;

    evb_flags_t module_flags;
    bx_t module_frame_bx;

    always_comb begin
      module_flags = '0;
      module_frame_bx = '0;
      if (check_info.copy.before_start) begin
        module_flags.no_frame = 1'b1;
      end else begin
        if (stale || (!tag_dbe && !tag_ok)) begin
          module_flags.no_frame = 1'b1;
          module_flags.stale = 1'b1;
        end else if (tag_dbe || data_dbe) begin
          module_flags.dbe = 1'b1;
        end else begin
          module_flags.no_frame = !present;
          module_flags.unlocked = !locked;
          module_frame_bx = present ? row_frame_bx : '0;
        end
        // A bad event BX reads as zero, so the compare can take the word bits directly.
        module_flags.bx_mismatch = bx_bad || (good && !data_dbe && present
            && row_frame_bx != event_bx);
      end
    end

    assign flags[m] = module_flags;
    assign frame_bx[m] = module_frame_bx;

    assign module_uncorr[m] = counted && enabled && !stale && (tag_dbe || (tag_ok && data_dbe));
    assign module_corr[m] = counted && enabled && good && !data_dbe && any_sbe;
    assign module_mismatch[m] = counted && enabled && module_flags.bx_mismatch;
  end

  function automatic evb_codes_t codes_of(input words_t words);
    logic [CODE_BITS-1:0] code_vector;
    for (int unsigned w = 0; w < DATA_WORDS; w++) begin
      code_vector[CODE_BITS-1-WORD_W*w-:WORD_W] = words[w];
    end
    code_vector[SW_CODE_W-1:0] = words[RING_STATUS_WORD][WORD_W-1-:SW_CODE_W];
    for (int unsigned n = 0; n < CELLS; n++) begin
      codes_of[n] = code_vector[CODE_BITS-1-CODE_W*n-:CODE_W];
    end
  endfunction

  // ERROR COUNTS
  logic [RING_COUNT_W-1:0] corr;
  logic [RING_COUNT_W-1:0] uncorr;
  logic [RING_COUNT_W-1:0] corr_r;
  logic [RING_COUNT_W-1:0] uncorr_r;
  logic [N_MODULES-1:0] mismatch_r;
  logic count_mismatch;

  // The event word's terms are added last, because its tag compare settles after the module
  // checks, which come from the captured rows.
  always_comb begin
    corr   = '0;
    uncorr = '0;
    for (int unsigned m = 0; m < N_MODULES; m++) begin
      corr   = corr + RING_COUNT_W'(module_corr[m]);
      uncorr = uncorr + RING_COUNT_W'(module_uncorr[m]);
    end
    corr   = corr + RING_COUNT_W'(counted && event_sbe && !bx_bad);
    uncorr = uncorr + RING_COUNT_W'(counted && event_dbe);
  end

  vae_tmr_reg #(
      .WIDTH(2 * RING_COUNT_W + N_MODULES)
  ) u_counts (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({corr, uncorr, module_mismatch}),
      .o_q       ({corr_r, uncorr_r, mismatch_r}),
      .o_mismatch(count_mismatch)
  );

  assign o_ring_corr   = corr_r;
  assign o_ring_uncorr = uncorr_r;
  assign o_bx_mismatch = mismatch_r;

  // RESULTS
  bx_t event_bx_r;
  logic bx_bad_r;
  evb_flags_t [N_MODULES-1:0] flags_r;
  bx_t [N_MODULES-1:0] frame_bx_r;

  always_ff @(posedge i_clk) begin
    if (check) begin
      event_bx_r <= counted && !bx_bad ? event_bx : '0;
      bx_bad_r <= counted && bx_bad;
      flags_r <= check_cut ? '0 : flags;
      frame_bx_r <= check_cut ? '0 : frame_bx;
    end
  end

  assign o_event_bx = event_bx_r;
  assign o_bx_bad   = bx_bad_r;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_result
    assign o_result[m] = '{
            flags: flags_r[m],
            frame_bx: frame_bx_r[m],
            codes: codes_of(words_r[m])
        };
  end

  always_comb begin
    o_result_copy = '0;
    o_result_cut  = 1'b0;
    for (int unsigned x = 0; x < CONTEXTS; x++) begin
      if (finishing[x]) begin
        o_result_copy = info_r[x].copy;
        o_result_cut  = state_r[x].cut;
      end
    end
  end

  assign o_result_valid = |finishing;
  assign o_relock_cut = o_result_valid && o_result_cut;

  assign o_seu = |context_mismatch || mark_mismatch || pipe_mismatch || count_mismatch;

  // ASSERTIONS
  // Written as single expressions so that the formal flow can read them as well.
  // verilog_format: off
  a_start_boundary: assert property (@(posedge i_clk)
      !i_rst_n || !i_copy_start || (i_run && i_phase == '0));
  a_start_free: assert property (@(posedge i_clk)
      !i_rst_n || !i_copy_start || free != '0);
  a_step_range: assert property (@(posedge i_clk)
      !i_rst_n || ((!state_r[0].active || (state_r[0].step != '0
      && state_r[0].step <= STEP_W'(T_RESULT))) && (!state_r[1].active
      || (state_r[1].step != '0 && state_r[1].step <= STEP_W'(T_RESULT)))));
  a_one_reader: assert property (@(posedge i_clk)
      !i_rst_n || (reading & (reading - 1'b1)) == '0);
  a_one_check: assert property (@(posedge i_clk)
      !i_rst_n || (checking & (checking - 1'b1)) == '0);
  a_one_result: assert property (@(posedge i_clk)
      !i_rst_n || (finishing & (finishing - 1'b1)) == '0);
  a_read_not_write: assert property (@(posedge i_clk)
      !i_rst_n || !write || read_enable == '0);
  a_mark_free: assert property (@(posedge i_clk)
      !i_rst_n || !mark_write || (!write && read_enable == '0));
  a_mark_relock: assert property (@(posedge i_clk)
      !i_rst_n || !mark_r.pending || !i_flush);
  a_read_phase: assert property (@(posedge i_clk)
      !i_rst_n || read_enable == '0 || (i_run && i_phase >= PHASE_W'(RING_SUBROWS)));
  a_event_read: assert property (@(posedge i_clk)
      !i_rst_n || event_valid_r == counted);
  a_counts_range: assert property (@(posedge i_clk)
      !i_rst_n || 32'(o_ring_corr) + 32'(o_ring_uncorr) <= N_MODULES + 1);
  a_counts_with_result: assert property (@(posedge i_clk)
      !i_rst_n || (o_result_valid && !o_result_cut)
      || (o_ring_corr == '0 && o_ring_uncorr == '0 && o_bx_mismatch == '0));
  // verilog_format: on

endmodule
