// Running top-N of a module: beat sort, merge and entry packing.
module vae_topn
  import vae_pkg::*;
  import vae_select_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  beat_keys_t               i_keys,
    input  logic                     i_load,
    input  logic                     i_first,
    input  logic                     i_emit,
    input  logic        [TOPN_W-1:0] i_count,
    output topn_words_t              o_words
);

  // Only the best TOPN_MAX keys of a beat can reach the result, so the rest of the network output
  // is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_keys_t sorted;
  /* verilator lint_on UNUSEDSIGNAL */
  topn_keys_t beat_best;
  logic [TOPN_MAX-1:0][TOPN_MAX-1:0] above;  // running entry i ranks above beat entry j
  topn_keys_t merged;
  topn_keys_t running_nxt;
  topn_keys_t running_r;
  entry_t [TOPN_MAX-1:0] entries;
  logic [TOPN_STRING_W-1:0] string_nxt;
  topn_words_t words_r;

  // BEAT SORT
  vae_sorter16 u_sorter (
      .i_clk (i_clk),
      .i_keys(i_keys),
      .o_keys(sorted)
  );

  assign beat_best = sorted[TOPN_MAX-1:0];

  // MERGE
  // Both lists are sorted, so the beat entries above a running entry form a prefix of the beat
  // list and the reverse also holds. An entry lands at its own index plus the length of that
  // prefix, found as the edge of the compare row.
  always_comb begin
    for (int unsigned i = 0; i < TOPN_MAX; i++) begin
      for (int unsigned j = 0; j < TOPN_MAX; j++) begin
        above[i][j] = ranks_above(running_r[i], beat_best[j]);
      end
    end
  end

  always_comb begin
    merged = '0;
    for (int unsigned place = 0; place < TOPN_MAX; place++) begin
      for (int unsigned i = 0; i <= place; i++) begin
        if (i == place) begin
          if (above[i][0]) merged[place] |= running_r[i];
        end else if (!above[i][place-i-1] && above[i][place-i]) begin
          merged[place] |= running_r[i];
        end
      end
      for (int unsigned j = 0; j <= place; j++) begin
        if (j == place) begin
          if (!above[0][j]) merged[place] |= beat_best[j];
        end else if (above[place-j-1][j] && !above[place-j][j]) begin
          merged[place] |= beat_best[j];
        end
      end
    end
  end

  assign running_nxt = i_first ? beat_best : merged;

  always_ff @(posedge i_clk) begin
    if (i_load) running_r <= running_nxt;
  end

  // PACKING
  always_comb begin
    for (int unsigned entry = 0; entry < TOPN_MAX; entry++) begin
      entries[entry] = {running_r[entry].addr, encode_cell(running_r[entry].value)};
    end
  end

  always_comb begin
    string_nxt = '0;
    for (int unsigned entry = 0; entry < TOPN_MAX; entry++) begin
      if (i_emit && entry < 32'(i_count)) string_nxt[ENTRY_W*entry+:ENTRY_W] = entries[entry];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) words_r <= '0;
    else words_r <= topn_words_t'(string_nxt);
  end

  assign o_words = words_r;

  // ASSERTIONS
  // i_emit comes from tag flops that clear only at the first reset edge, and that edge still
  // samples their power-up value, so the check is disabled in reset.
  a_running_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_emit |-> topn_sorted(running_r));

endmodule
