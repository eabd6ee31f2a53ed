// Top-N sorting network and threshold compaction over the cell stream.
module vae_select
  import vae_pkg::*;
(
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_flush,
  input  tag_t                                          i_tag,
  input  logic   [CELLS_PER_CYCLE-1:0][CELL_W-1:0]      i_cells,
  output tag_t                                          o_topn_tag,
  output logic   [FIXED_WORDS_MAX-1:0][LANE_W-1:0]      o_topn_words,
  output tag_t                                          o_th_tag,
  output logic   [                4:0]                  o_th_count,
  output entry_t [CELLS_PER_CYCLE-1:0]                  o_th_entries,
  output logic   [          SUM_W-1:0]                  o_th_sum,
  output logic                                          o_seu_global
);
endmodule
