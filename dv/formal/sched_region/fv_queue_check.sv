// Shape of one module's descriptor queue and region.
module fv_queue_check
  import vae_pkg::*;
#(
    parameter bit ASSUME = 1'b0  // take the shape as given instead of checking it
) (
    input logic                       i_check,
    input th_desc_t [DESCRIPTORS-1:0] i_desc,
    input logic     [    QUEUE_W-1:0] i_head,
    input logic     [    QUEUE_W-1:0] i_tail,
    input logic     [      PTR_W-1:0] i_wp,
    input logic     [      PTR_W-1:0] i_rp
);

  logic [    QUEUE_W-1:0] count;
  logic [      PTR_W-1:0] used;
  logic                   bounded;
  logic                   anchored;
  logic [DESCRIPTORS-1:0] chained;
  logic [DESCRIPTORS-1:0] enclosed;
  logic [DESCRIPTORS-1:0] sized;
  logic [DESCRIPTORS-1:0] ordered;

  assign count = i_tail - i_head;
  assign used = i_wp - i_rp;
  assign bounded = (count <= QUEUE_W'(DESCRIPTORS)) && (used <= PTR_W'(REGION_ENTRIES));
  assign anchored = (count == '0) ? (i_rp == i_wp) : (i_desc[i_head[DESC_W-1:0]].start == i_rp);

  // records back to back, each inside the used part, and only the oldest
  // one with words left part-sent
  always_comb begin
    logic pending_seen;
    pending_seen = 1'b0;
    for (int o = 0; o < DESCRIPTORS; o++) begin
      logic [DESC_W-1:0] index;
      logic [PTR_W-1:0] record_end;
      logic [PTR_W-1:0] next_start;
      logic [PTR_W-1:0] start_offset;
      logic [PTR_W:0] end_offset;
      index = i_head[DESC_W-1:0] + DESC_W'(o);
      record_end = i_desc[index].start + PTR_W'(i_desc[index].count);
      next_start = (QUEUE_W'(o + 1) < count) ? i_desc[index+DESC_W'(1)].start : i_wp;
      start_offset = i_desc[index].start - i_rp;
      end_offset = (PTR_W + 1)'(start_offset) + (PTR_W + 1)'(i_desc[index].count);
      chained[o] = (QUEUE_W'(o) >= count) || (record_end == next_start);
      enclosed[o] = (QUEUE_W'(o) >= count) || (end_offset <= (PTR_W + 1)'(used));
      sized[o] = (QUEUE_W'(o) >= count) || ((i_desc[index].count <= ENTRY_COUNT_W'(CELLS))
          && (i_desc[index].remaining <= record_words(i_desc[index].count)));
      ordered[o] = 1'b1;
      if ((QUEUE_W'(o) < count) && (i_desc[index].remaining != '0)) begin
        ordered[o] = !pending_seen ||
            (i_desc[index].remaining == record_words(i_desc[index].count));
        pending_seen = 1'b1;
      end
    end
  end

  if (ASSUME) begin : g_assume
    always_comb begin
      if (i_check)
        assume (bounded && anchored && (&chained) && (&enclosed) && (&sized) && (&ordered));
    end
  end else begin : g_assert
    always_comb begin
      if (i_check) begin
        assert (bounded);
        assert (anchored);
        assert (&chained);
        assert (&enclosed);
        assert (&sized);
        assert (&ordered);
      end
    end
  end

endmodule
