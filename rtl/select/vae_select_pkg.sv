// Keys, sorting network table and rank functions of the selection unit.
package vae_select_pkg;
  import vae_pkg::*;

  // KEYS
  typedef struct packed {
    logic [CELL_W-1:0] value;
    logic [ADDR_W-1:0] addr;
  } cell_key_t;

  typedef cell_key_t [CELLS_PER_CYCLE-1:0] beat_keys_t;
  typedef cell_key_t [TOPN_MAX-1:0] topn_keys_t;

  parameter int unsigned TOPN_STRING_W = FIXED_WORDS_MAX * LANE_W;
  typedef logic [FIXED_WORDS_MAX-1:0][LANE_W-1:0] topn_words_t;
  parameter int unsigned BEAT_SUM_W = CELL_W + 4;
  parameter int unsigned QUAD_SUM_W = CELL_W + 2;
  parameter int unsigned POS_W = 4;
  parameter int unsigned TH_COUNT_W = 5;

  // SORTING NETWORK
  // Batcher odd-even merge sort with one row per compare level. Line i meets line
  // SORT_PARTNER[level][i], and a line that is its own partner passes through.
  parameter int unsigned SORT_LEVELS = 10;
  parameter int unsigned SORT_STAGE1_END = 4;
  parameter int unsigned SORT_STAGE2_END = 7;

  parameter int unsigned SORT_PARTNER[SORT_LEVELS][CELLS_PER_CYCLE] = '{
      '{1, 0, 3, 2, 5, 4, 7, 6, 9, 8, 11, 10, 13, 12, 15, 14},
      '{2, 3, 0, 1, 6, 7, 4, 5, 10, 11, 8, 9, 14, 15, 12, 13},
      '{4, 2, 1, 7, 0, 6, 5, 3, 12, 10, 9, 15, 8, 14, 13, 11},
      '{8, 5, 6, 3, 4, 1, 2, 15, 0, 13, 14, 11, 12, 9, 10, 7},
      '{0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15},
      '{0, 2, 1, 4, 3, 6, 5, 7, 8, 10, 9, 12, 11, 14, 13, 15},
      '{0, 9, 10, 11, 12, 13, 14, 7, 8, 1, 2, 3, 4, 5, 6, 15},
      '{0, 1, 2, 3, 8, 9, 10, 11, 4, 5, 6, 7, 12, 13, 14, 15},
      '{0, 1, 4, 5, 2, 3, 8, 9, 6, 7, 12, 13, 10, 11, 14, 15},
      '{0, 2, 1, 4, 3, 6, 5, 8, 7, 10, 9, 12, 11, 14, 13, 15}
  };

  // RANKING
  // Larger value first, and the lower address wins a tie.
  function automatic logic ranks_above(input cell_key_t first, input cell_key_t second);
    return {first.value, ~first.addr} > {second.value, ~second.addr};
  endfunction

  // The better key of a pair goes to the lower line.
  function automatic beat_keys_t sort_levels(input beat_keys_t keys, input int unsigned first_level,
                                             input int unsigned last_level);
    beat_keys_t level_in;
    beat_keys_t level_out;
    level_out = keys;
    for (int unsigned level = first_level; level < last_level; level++) begin
      level_in = level_out;
      for (int unsigned index = 0; index < CELLS_PER_CYCLE; index++) begin
        int unsigned partner;
        partner = SORT_PARTNER[level][index];
        if (partner > index) begin
          level_out[index] = ranks_above(level_in[index], level_in[partner]) ? level_in[index] :
              level_in[partner];
        end else if (partner < index) begin
          level_out[index] = ranks_above(level_in[partner], level_in[index]) ? level_in[index] :
              level_in[partner];
        end
      end
    end
    return level_out;
  endfunction

  function automatic logic topn_sorted(input topn_keys_t keys);
    logic sorted;
    sorted = 1'b1;
    for (int unsigned index = 1; index < TOPN_MAX; index++) begin
      if (!ranks_above(keys[index-1], keys[index])) sorted = 1'b0;
    end
    return sorted;
  endfunction

endpackage
