// Zero suppression and subpacket words, one module per cycle.
module vae_evb_zs
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    localparam int unsigned STAGES    = 4,
    localparam int unsigned SUB_WORDS = 1 + BITMAP_WORDS + CODE_WORDS,
    localparam int unsigned SUB_LEN_W = $clog2(SUB_WORDS + 1)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic            [   STAGES-1:0]             i_load,       // stage valids
    input  logic            [    MOD_W-1:0]             i_module,
    input  logic                                        i_active,     // mode not off, not cut
    input  logic                                        i_raw,
    input  evb_thresholds_t                             i_threshold,
    input  evb_result_t                                 i_result,
    output logic            [SUB_WORDS-1:0][WORD_W-1:0] o_words,
    output logic            [SUB_LEN_W-1:0]             o_length,
    output logic                                        o_seu
);

  localparam int unsigned DROP_W = $clog2(CELLS);
  localparam int unsigned LEVELS = $clog2(CELLS);
  localparam int unsigned GROUP_LEVELS = 3;
  localparam int unsigned GROUP = 1 << GROUP_LEVELS;
  localparam int unsigned GROUPS = CELLS / GROUP;
  localparam int unsigned LOCAL_W = GROUP_LEVELS;
  localparam int unsigned GROUP_W = GROUP_LEVELS + 1;
  localparam int unsigned TOTAL_W = $clog2(CELLS + 1);
  localparam int unsigned EARLY_STEPS = 3;
  localparam int unsigned WORD_SHIFT = $clog2(WORD_W);
  localparam int unsigned STREAM_W = CODE_WORDS * WORD_W;
  localparam int unsigned BITMAP_W = BITMAP_WORDS * WORD_W;

  // COMPARE
  logic [CELLS-1:0] keep;
  logic has_data;
  logic [WORD_W-1:0] header;
  logic [DROP_W-1:0] block[GROUP_LEVELS+1][CELLS];  // drops in blocks of 2^level cells
  logic [CELLS-1:0][LOCAL_W-1:0] local_drops;

  assign has_data = i_active && (i_result.flags == '0);

  always_comb begin
    for (int i = 0; i < CELLS; i++) keep[i] = i_raw || (i_result.codes[i] > i_threshold[i]);
  end

  always_comb begin
    header = '0;
    if (i_active) begin
      header = (WORD_W'(i_module) << SH_MODULE_LSB) | (WORD_W'(i_result.frame_bx) << SH_BX_LSB)
          | (WORD_W'(i_raw ? EVB_RAW : EVB_ZS) << SH_MODE_LSB) | WORD_W'(i_result.flags);
    end
  end

  // Drops before cell i are the block sums picked by the set bits of i, so the count is a tree
  // rather than a chain. The first cycle sums blocks within a group of eight cells.
  always_comb begin
    block = '{default: '{default: '0}};
    for (int i = 0; i < CELLS; i++) block[0][i] = DROP_W'(!keep[i]);
    for (int level = 1; level <= GROUP_LEVELS; level++) begin
      for (int b = 0; b < (CELLS >> level); b++) begin
        block[level][b] = block[level-1][2*b] + block[level-1][2*b+1];
      end
    end
    for (int i = 0; i < CELLS; i++) begin
      logic [DROP_W-1:0] sum;
      sum = '0;
      for (int level = 0; level < GROUP_LEVELS; level++) begin
        if (i[level]) sum = sum + block[level][(i>>level)-1];
      end
      local_drops[i] = LOCAL_W'(sum);
    end
  end

  logic [CELLS-1:0] compare_keep_r;
  evb_codes_t compare_codes_r;
  logic [CELLS-1:0][LOCAL_W-1:0] compare_local_r;
  logic [WORD_W-1:0] compare_header_r;
  logic [GROUPS-1:0][GROUP_W-1:0] group_drops;
  logic [GROUPS-1:0][GROUP_W-1:0] compare_group_r;
  logic compare_active_r;
  logic compare_data_r;
  logic compare_raw_r;
  logic compare_seu;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) group_drops[g] = GROUP_W'(block[GROUP_LEVELS][g]);
  end

  always_ff @(posedge i_clk) begin
    if (i_load[0]) begin
      compare_keep_r <= keep;
      for (int i = 0; i < CELLS; i++) compare_codes_r[i] <= keep[i] ? i_result.codes[i] : '0;
      compare_local_r  <= local_drops;
      compare_header_r <= header;
    end
  end

  // Tags and drop counts set the subpacket length, so they are triplicated.
  vae_tmr_reg #(
      .WIDTH(3 + GROUPS * GROUP_W)
  ) u_compare_tags (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load[0]),
      .i_d       ({i_active, has_data, i_raw, group_drops}),
      .o_q       ({compare_active_r, compare_data_r, compare_raw_r, compare_group_r}),
      .o_mismatch(compare_seu)
  );

  // COUNT
  logic [TOTAL_W-1:0] group_block[LEVELS][GROUPS];
  logic [CELLS-1:0][DROP_W-1:0] shift;
  logic [TOTAL_W-1:0] drops;

  always_comb begin
    group_block = '{default: '{default: '0}};
    for (int g = 0; g < GROUPS; g++) group_block[GROUP_LEVELS][g] = TOTAL_W'(compare_group_r[g]);
    for (int level = GROUP_LEVELS + 1; level < LEVELS; level++) begin
      for (int b = 0; b < (CELLS >> level); b++) begin
        group_block[level][b] = group_block[level-1][2*b] + group_block[level-1][2*b+1];
      end
    end
    for (int i = 0; i < CELLS; i++) begin
      logic [DROP_W-1:0] sum;
      sum = DROP_W'(compare_local_r[i]);
      for (int level = GROUP_LEVELS; level < LEVELS; level++) begin
        if (i[level]) sum = sum + DROP_W'(group_block[level][(i>>level)-1]);
      end
      shift[i] = compare_keep_r[i] ? sum : '0;
    end
    drops = '0;
    for (int level = GROUP_LEVELS; level < LEVELS; level++) begin
      if (CELLS[level]) drops = drops + group_block[level][(CELLS>>level)-1];
    end
  end

  logic [CELLS-1:0] count_keep_r;
  evb_codes_t count_codes_r;
  logic [CELLS-1:0][DROP_W-1:0] count_shift_r;
  logic [KEPT_W-1:0] count_kept_r;
  logic [WORD_W-1:0] count_header_r;
  logic count_active_r;
  logic count_data_r;
  logic count_raw_r;
  logic count_seu;

  always_ff @(posedge i_clk) begin
    if (i_load[1]) begin
      count_keep_r   <= compare_keep_r;
      count_codes_r  <= compare_codes_r;
      count_shift_r  <= shift;
      count_header_r <= compare_header_r;
    end
  end

  vae_tmr_reg #(
      .WIDTH(3 + KEPT_W)
  ) u_count_tags (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load[1]),
      .i_d       ({compare_active_r, compare_data_r, compare_raw_r, KEPT_W'(CELLS - 32'(drops))}),
      .o_q       ({count_active_r, count_data_r, count_raw_r, count_kept_r}),
      .o_mismatch(count_seu)
  );

  // SQUEEZE
  // Step j moves each kept code down by 2^j cells when bit j of its shift is set. Between two kept
  // cells the shift grows by less than their distance, which keeps kept codes from meeting.
  function automatic evb_codes_t squeeze_codes(input int step, input evb_codes_t codes,
                                               input logic [CELLS-1:0][DROP_W-1:0] shifts);
    evb_codes_t moved;
    for (int q = 0; q < CELLS; q++) begin
      moved[q] = shifts[q][step] ? '0 : codes[q];
      if ((q + (1 << step) < CELLS) && shifts[q+(1<<step)][step]) begin
        moved[q] = moved[q] | codes[q+(1<<step)];
      end
    end
    return moved;
  endfunction

  function automatic logic [CELLS-1:0][DROP_W-1:0] squeeze_shifts(
      input int step, input logic [CELLS-1:0][DROP_W-1:0] shifts);
    logic [CELLS-1:0][DROP_W-1:0] moved;
    for (int q = 0; q < CELLS; q++) begin
      moved[q] = shifts[q][step] ? '0 : shifts[q];
      if ((q + (1 << step) < CELLS) && shifts[q+(1<<step)][step]) begin
        moved[q] = moved[q] | (shifts[q+(1<<step)] & ~(DROP_W'(1) << step));
      end
    end
    return moved;
  endfunction

  evb_codes_t early_codes;
  logic [CELLS-1:0][DROP_W-1:0] early_shifts;
  logic [KEPT_W-1:0] kept;
  logic [TOTAL_W+CODE_W-1:0] kept_bits;
  logic [SUB_LEN_W-1:0] code_count;
  logic [SUB_LEN_W-1:0] length;

  always_comb begin
    early_codes  = count_codes_r;
    early_shifts = count_shift_r;
    for (int step = 0; step < EARLY_STEPS; step++) begin
      early_codes  = squeeze_codes(step, early_codes, early_shifts);
      early_shifts = squeeze_shifts(step, early_shifts);
    end
  end

  assign kept = count_data_r ? count_kept_r : '0;
  assign kept_bits = (TOTAL_W + CODE_W)'(kept) * (TOTAL_W + CODE_W)'(CODE_W);
  assign code_count = SUB_LEN_W'((32'(kept_bits) + WORD_W - 1) >> WORD_SHIFT);

  always_comb begin
    if (!count_active_r) length = '0;
    else if (!count_data_r) length = SUB_LEN_W'(1);
    else if (count_raw_r) length = SUB_LEN_W'(1 + CODE_WORDS);
    else length = SUB_LEN_W'(1 + BITMAP_WORDS) + code_count;
  end

  logic [CELLS-1:0] squeeze_keep_r;
  evb_codes_t squeeze_codes_r;
  logic [CELLS-1:0][DROP_W-1:0] squeeze_shift_r;
  logic [WORD_W-1:0] squeeze_header_r;
  logic [SUB_LEN_W-1:0] squeeze_length_r;
  logic squeeze_data_r;
  logic squeeze_raw_r;
  logic squeeze_seu;

  always_ff @(posedge i_clk) begin
    if (i_load[2]) begin
      squeeze_keep_r   <= count_keep_r;
      squeeze_codes_r  <= early_codes;
      squeeze_shift_r  <= early_shifts;
      squeeze_header_r <= count_header_r | (WORD_W'(kept) << SH_KEPT_LSB);
    end
  end

  vae_tmr_reg #(
      .WIDTH(2 + SUB_LEN_W)
  ) u_squeeze_tags (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load[2]),
      .i_d       ({count_data_r, count_raw_r, length}),
      .o_q       ({squeeze_data_r, squeeze_raw_r, squeeze_length_r}),
      .o_mismatch(squeeze_seu)
  );

  // SUBPACKET WORDS
  evb_codes_t late_codes;
  logic [CELLS-1:0][DROP_W-1:0] late_shifts;
  logic [STREAM_W-1:0] stream;
  logic [BITMAP_W-1:0] bitmap;
  logic [CODE_WORDS-1:0][WORD_W-1:0] code_words;
  logic [SUB_WORDS-1:0][WORD_W-1:0] words;

  always_comb begin
    late_codes  = squeeze_codes_r;
    late_shifts = squeeze_shift_r;
    for (int step = EARLY_STEPS; step < LEVELS; step++) begin
      late_codes  = squeeze_codes(step, late_codes, late_shifts);
      late_shifts = squeeze_shifts(step, late_shifts);
    end
  end

  // first kept code and cell 0 at the most significant end
  always_comb begin
    stream = '0;
    bitmap = '0;
    for (int i = 0; i < CELLS; i++) begin
      stream[STREAM_W-1-CODE_W*i-:CODE_W] = late_codes[i];
      bitmap[BITMAP_W-1-i] = squeeze_keep_r[i];
    end
    for (int w = 0; w < CODE_WORDS; w++) code_words[w] = stream[STREAM_W-1-WORD_W*w-:WORD_W];
  end

  always_comb begin
    words = '0;
    words[0] = squeeze_header_r;
    if (squeeze_data_r && squeeze_raw_r) begin
      words[1+:CODE_WORDS] = code_words;
    end else if (squeeze_data_r) begin
      for (int w = 0; w < BITMAP_WORDS; w++) words[1+w] = bitmap[BITMAP_W-1-WORD_W*w-:WORD_W];
      words[1+BITMAP_WORDS+:CODE_WORDS] = code_words;
    end
  end

  logic length_seu;

  always_ff @(posedge i_clk) begin
    if (i_load[3]) o_words <= words;
  end

  vae_tmr_reg #(
      .WIDTH(SUB_LEN_W)
  ) u_length (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load[3]),
      .i_d       (squeeze_length_r),
      .o_q       (o_length),
      .o_mismatch(length_seu)
  );

  assign o_seu = compare_seu | count_seu | squeeze_seu | length_seu;

  // ASSERTIONS
  logic [CELLS-1:0] shift_steps;
  logic [SUB_WORDS-1:0] word_used;
  int unsigned kept_total;

  always_comb begin
    kept_total = $countones(compare_keep_r);
    for (int i = 0; i < CELLS; i++) begin
      shift_steps[i] = !compare_keep_r[i] || (32'(shift[i]) <= i);
    end
    for (int w = 0; w < SUB_WORDS; w++) begin
      word_used[w] = (words[w] == '0) || (w < 32'(squeeze_length_r));
    end
  end

  a_shift_bound :
  assert property (@(posedge i_clk) !i_rst_n || !i_load[1] || (&shift_steps));
  a_drop_total :
  assert property (@(posedge i_clk) !i_rst_n || !i_load[1] || (32'(drops) + kept_total == CELLS));
  a_squeezed :
  assert property (@(posedge i_clk) !i_rst_n || !i_load[3] || (late_shifts == '0));
  a_words_inside :
  assert property (@(posedge i_clk) !i_rst_n || !i_load[3] || (&word_used));
  a_length_range :
  assert property (@(posedge i_clk)
      !i_rst_n || !i_load[3] || (squeeze_length_r <= SUB_LEN_W'(SUB_WORDS)));

endmodule
