// Scan results of one module against the queue they were taken from.
module fv_scan_check
  import vae_pkg::*;
#(
    parameter bit ASSUME = 1'b0  // take the results as given instead of checking them
) (
    input logic                                    i_check,
    input logic                                    i_taking_part,
    input crossing_t                               i_building,
    input th_desc_t  [DESCRIPTORS-1:0]             i_desc,
    input logic      [    QUEUE_W-1:0]             i_head,
    input logic      [    QUEUE_W-1:0]             i_tail,
    input logic      [DESCRIPTORS-1:0]             i_drop,
    input logic      [            3:0]             i_elig,
    input logic      [ CANDIDATES-1:0][DESC_W-1:0] i_cand_index,
    input logic      [ CANDIDATES-1:0]             i_cand_valid
);

  logic [QUEUE_W-1:0] count;
  logic [DESCRIPTORS-1:0][DESC_W-1:0] position;
  logic [DESCRIPTORS-1:0] pending;
  logic [DESCRIPTORS-1:0] ready;
  logic [CANDIDATES-1:0][DESC_W-1:0] cand_position;
  logic [6:0] listed;
  logic [DESCRIPTORS-1:0] dropped_ok;
  logic [DESCRIPTORS-1:0] covered;
  logic [CANDIDATES-1:0] chosen_ok;
  logic sum_ok;

  assign count = i_tail - i_head;

  // A ready record is eligible by the rules of the specification: queued,
  // words left, not past its deadline and old enough.
  always_comb begin
    for (int i = 0; i < DESCRIPTORS; i++) begin
      position[i] = DESC_W'(i) - i_head[DESC_W-1:0];
      pending[i] = (QUEUE_W'(position[i]) < count) && (i_desc[i].remaining != '0);
      ready[i] = i_taking_part && pending[i] && !i_drop[i] &&
          ($signed(i_desc[i].deadline - i_building) >= 0) &&
          ($signed(i_building - i_desc[i].crossing) >= $signed(CROSS_W'(ELIGIBLE_AFTER)));
    end
    for (int k = 0; k < CANDIDATES; k++) cand_position[k] = i_cand_index[k] - i_head[DESC_W-1:0];
  end

  // candidates
  always_comb begin
    listed = '0;
    for (int k = 0; k < CANDIDATES; k++) begin
      chosen_ok[k] = 1'b1;
      if (i_cand_valid[k]) begin
        chosen_ok[k] = ready[i_cand_index[k]];
        if (k > 0) chosen_ok[k] &= i_cand_valid[k-1] && (cand_position[k-1] < cand_position[k]);
        listed = listed + 7'(i_desc[i_cand_index[k]].remaining);
      end
    end
    sum_ok = (i_elig <= 4'(POOL_MAX + 1))
        && (listed >= ((i_elig < 4'(POOL_MAX)) ? 7'(i_elig) : 7'(POOL_MAX)))
        && (i_taking_part || ((i_elig == '0) && (i_cand_valid == '0)));
  end

  // every ready record is a candidate or queued behind the last one
  always_comb begin
    for (int i = 0; i < DESCRIPTORS; i++) begin
      logic listed_here;
      listed_here = 1'b0;
      for (int k = 0; k < CANDIDATES; k++)
      if (i_cand_valid[k] && (i_cand_index[k] == DESC_W'(i))) listed_here = 1'b1;
      dropped_ok[i] = !i_drop[i] || pending[i];
      covered[i] = !ready[i] || listed_here
          || ((&i_cand_valid) && (position[i] > cand_position[CANDIDATES-1]));
    end
  end

  if (ASSUME) begin : g_assume
    always_comb begin
      if (i_check) assume ((&chosen_ok) && sum_ok && (&dropped_ok) && (&covered));
    end
  end else begin : g_assert
    always_comb begin
      if (i_check) begin
        assert (&chosen_ok);
        assert (sum_ok);
        assert (&dropped_ok);
        assert (&covered);
      end
    end
  end

endmodule
