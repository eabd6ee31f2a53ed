// Kind and record of every send-list word against the fetched records.
module fv_plan_check
  import vae_pkg::*;
#(
    parameter bit ASSUME = 1'b0  // take the list as given instead of checking it
) (
    input logic                      i_check,
    input th_desc_t [CANDIDATES-1:0] i_record,
    input th_word_t [  POOL_MAX-1:0] i_words
);

  logic [CANDIDATES-1:0][6:0] bound;
  logic [POOL_MAX-1:0] listed_ok;

  always_comb begin
    logic [6:0] running;
    running = '0;
    for (int k = 0; k < CANDIDATES; k++) begin
      running  = running + 7'(i_record[k].remaining);
      bound[k] = running;
    end
    for (int w = 0; w < POOL_MAX; w++) begin
      logic [CAND_W-1:0] record;
      record = '0;
      for (int k = 0; k < CANDIDATES - 1; k++) if (7'(w) >= bound[k]) record = record + CAND_W'(1);
      listed_ok[w] = ((i_words[w].kind == TH_NONE) == (7'(w) >= bound[CANDIDATES-1]))
          && (i_words[w].record == record);
    end
  end

  if (ASSUME) begin : g_assume
    always_comb begin
      if (i_check) assume (&listed_ok);
    end
  end else begin : g_assert
    always_comb begin
      if (i_check) assert (&listed_ok);
    end
  end

endmodule
