// Pipelined 16-key sorting network, best key first.
module vae_sorter16
  import vae_pkg::*;
  import vae_select_pkg::*;
(
    input  logic       i_clk,
    input  beat_keys_t i_keys,
    output beat_keys_t o_keys
);

  beat_keys_t stage1_nxt;
  beat_keys_t stage1_r;
  beat_keys_t stage2_nxt;
  beat_keys_t stage2_r;
  beat_keys_t stage3_nxt;
  beat_keys_t stage3_r;

  // NETWORK
  assign stage1_nxt = sort_levels(i_keys, 0, SORT_STAGE1_END);
  assign stage2_nxt = sort_levels(stage1_r, SORT_STAGE1_END, SORT_STAGE2_END);
  assign stage3_nxt = sort_levels(stage2_r, SORT_STAGE2_END, SORT_LEVELS);

  always_ff @(posedge i_clk) begin
    stage1_r <= stage1_nxt;
    stage2_r <= stage2_nxt;
    stage3_r <= stage3_nxt;
  end

  assign o_keys = stage3_r;

  // ASSERTIONS
  function automatic bit pairs_symmetric();
    for (int unsigned level = 0; level < SORT_LEVELS; level++) begin
      for (int unsigned index = 0; index < CELLS_PER_CYCLE; index++) begin
        if (SORT_PARTNER[level][SORT_PARTNER[level][index]] != index) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  localparam bit PAIRS_SYMMETRIC = pairs_symmetric();

  if (!PAIRS_SYMMETRIC) begin : g_bad_network
    $error("sorting network pairs are not symmetric");
  end

endmodule
