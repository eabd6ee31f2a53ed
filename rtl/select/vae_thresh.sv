// Threshold compaction and module sum of the cell stream.
module vae_thresh
  import vae_pkg::*;
  import vae_select_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  beat_keys_t                       i_keys,
    input  logic       [         CELL_W-1:0] i_threshold,
    input  logic                             i_accumulate,
    input  logic                             i_first,
    input  logic                             i_keep,
    input  logic                             i_last,
    output logic       [     TH_COUNT_W-1:0] o_count,
    output entry_t     [CELLS_PER_CYCLE-1:0] o_entries,
    output logic       [          SUM_W-1:0] o_sum
);

  localparam int unsigned QUADS = CELLS_PER_CYCLE / 4;

  logic [CELLS_PER_CYCLE-1:0] flags_nxt;
  logic [CELLS_PER_CYCLE-1:0] flags_b_r;
  logic [QUADS-1:0][QUAD_SUM_W-1:0] quad_nxt;
  logic [QUADS-1:0][QUAD_SUM_W-1:0] quad_b_r;
  beat_keys_t keys_b_r;

  logic [CELLS_PER_CYCLE-1:0][TH_COUNT_W-1:0] prefix;
  logic [CELLS_PER_CYCLE-1:0][POS_W-1:0] pos_nxt;
  logic [CELLS_PER_CYCLE-1:0][POS_W-1:0] pos_c_r;
  logic [CELLS_PER_CYCLE-1:0] flags_c_r;
  beat_keys_t keys_c_r;
  logic [TH_COUNT_W-1:0] count_c_r;
  logic [BEAT_SUM_W-1:0] beat_sum_nxt;
  logic [BEAT_SUM_W-1:0] beat_sum_c_r;

  beat_keys_t compact_nxt;
  beat_keys_t compact_d_r;
  logic [TH_COUNT_W-1:0] count_d_r;
  logic [SUM_W-1:0] sum_nxt;
  logic [SUM_W-1:0] sum_d_r;

  entry_t [CELLS_PER_CYCLE-1:0] entries_nxt;
  entry_t [CELLS_PER_CYCLE-1:0] entries_e_r;
  logic [TH_COUNT_W-1:0] count_e_r;
  logic [SUM_W-1:0] sum_e_r;

  entry_t [CELLS_PER_CYCLE-1:0] entries_f_r;
  logic [TH_COUNT_W-1:0] count_f_r;
  logic [SUM_W-1:0] sum_f_r;

  // COMPARE AND PARTIAL SUMS
  always_comb begin
    for (int unsigned i = 0; i < CELLS_PER_CYCLE; i++) begin
      flags_nxt[i] = i_keys[i].value >= i_threshold;
    end
    for (int unsigned q = 0; q < QUADS; q++) begin
      quad_nxt[q] = (QUAD_SUM_W'(i_keys[4*q].value) + QUAD_SUM_W'(i_keys[4*q+1].value))
          + (QUAD_SUM_W'(i_keys[4*q+2].value) + QUAD_SUM_W'(i_keys[4*q+3].value));
    end
  end

  always_ff @(posedge i_clk) begin
    flags_b_r <= flags_nxt;
    quad_b_r  <= quad_nxt;
    keys_b_r  <= i_keys;
  end

  // PREFIX COUNTS
  always_comb begin
    for (int unsigned i = 0; i < CELLS_PER_CYCLE; i++) prefix[i] = TH_COUNT_W'(flags_b_r[i]);
    for (int unsigned span = 1; span < CELLS_PER_CYCLE; span = span * 2) begin
      for (int unsigned i = CELLS_PER_CYCLE - 1; i >= span; i--) begin
        prefix[i] = prefix[i] + prefix[i-span];
      end
    end
    pos_nxt[0] = '0;
    for (int unsigned i = 1; i < CELLS_PER_CYCLE; i++) pos_nxt[i] = POS_W'(prefix[i-1]);
    beat_sum_nxt = (BEAT_SUM_W'(quad_b_r[0]) + BEAT_SUM_W'(quad_b_r[1]))
        + (BEAT_SUM_W'(quad_b_r[2]) + BEAT_SUM_W'(quad_b_r[3]));
  end

  always_ff @(posedge i_clk) begin
    pos_c_r      <= pos_nxt;
    flags_c_r    <= flags_b_r;
    keys_c_r     <= keys_b_r;
    count_c_r    <= prefix[CELLS_PER_CYCLE-1];
    beat_sum_c_r <= beat_sum_nxt;
  end

  // COMPACTION AND MODULE SUM
  always_comb begin
    compact_nxt = '0;
    for (int unsigned place = 0; place < CELLS_PER_CYCLE; place++) begin
      for (int unsigned i = place; i < CELLS_PER_CYCLE; i++) begin
        if (flags_c_r[i] && 32'(pos_c_r[i]) == place) compact_nxt[place] |= keys_c_r[i];
      end
    end
    sum_nxt = (i_first ? '0 : sum_d_r) + SUM_W'(beat_sum_c_r);
  end

  always_ff @(posedge i_clk) begin
    compact_d_r <= compact_nxt;
    count_d_r   <= count_c_r;
    if (i_accumulate) sum_d_r <= sum_nxt;
  end

  // ENTRIES
  always_comb begin
    for (int unsigned place = 0; place < CELLS_PER_CYCLE; place++) begin
      entries_nxt[place] = {compact_d_r[place].addr, encode_cell(compact_d_r[place].value)};
    end
  end

  always_ff @(posedge i_clk) begin
    entries_e_r <= entries_nxt;
    count_e_r   <= count_d_r;
    sum_e_r     <= sum_d_r;
  end

  // OUTPUT
  // Reset clears the outputs along with the tags in front of them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_keep) begin
      entries_f_r <= '0;
      count_f_r   <= '0;
      sum_f_r     <= '0;
    end else begin
      entries_f_r <= entries_e_r;
      count_f_r   <= count_e_r;
      sum_f_r     <= i_last ? sum_e_r : '0;
    end
  end

  assign o_entries = entries_f_r;
  assign o_count   = count_f_r;
  assign o_sum     = sum_f_r;

  // ASSERTIONS
  function automatic logic tail_clear(input entry_t [CELLS_PER_CYCLE-1:0] entries,
                                      input logic [TH_COUNT_W-1:0] count);
    logic clear;
    clear = 1'b1;
    for (int unsigned place = 0; place < CELLS_PER_CYCLE; place++) begin
      if (place >= 32'(count) && entries[place] != '0) clear = 1'b0;
    end
    return clear;
  endfunction

  // i_keep comes from tag flops that clear only at the first reset edge, and that edge still
  // samples their power-up value, so the checks are disabled in reset.
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_keep |-> count_e_r <= TH_COUNT_W'(CELLS_PER_CYCLE));

  // verilog_format: off
  a_tail_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_keep |-> tail_clear(entries_e_r, count_e_r));
  // verilog_format: on

endmodule
