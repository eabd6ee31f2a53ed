// Shape of one module's descriptor queue and region.
module fv_queue_check
  import vae_pkg::*;
(
    input logic                       i_check,
    input th_desc_t [DESCRIPTORS-1:0] i_desc,
    input logic     [    QUEUE_W-1:0] i_head,
    input logic     [    QUEUE_W-1:0] i_tail,
    input logic     [      PTR_W-1:0] i_wp,
    input logic     [      PTR_W-1:0] i_rp
);

  logic [QUEUE_W-1:0] count;
  logic [  PTR_W-1:0] used;

  assign count = i_tail - i_head;
  assign used  = i_wp - i_rp;

  always_comb begin
    logic pending_seen;
    pending_seen = 1'b0;
    if (i_check) begin
      assert (count <= QUEUE_W'(DESCRIPTORS));
      assert (used <= PTR_W'(REGION_ENTRIES));
      if (count == '0)
        assert (i_rp == i_wp);
        else assert (i_desc[i_head[DESC_W-1:0]].start == i_rp);

      // records back to back, each inside the used part, and only the
      // oldest one with words left part-sent
      for (int o = 0; o < DESCRIPTORS; o++) begin
        logic [DESC_W-1:0] index;
        logic [PTR_W-1:0] record_end;
        logic [PTR_W-1:0] start_offset;
        logic [PTR_W:0] end_offset;
        index = i_head[DESC_W-1:0] + DESC_W'(o);
        record_end = i_desc[index].start + PTR_W'(i_desc[index].count);
        start_offset = i_desc[index].start - i_rp;
        end_offset = (PTR_W + 1)'(start_offset) + (PTR_W + 1)'(i_desc[index].count);
        if (QUEUE_W'(o) < count) begin
          assert (i_desc[index].count <= ENTRY_COUNT_W'(CELLS));
          assert (i_desc[index].remaining <= record_words(i_desc[index].count));
          assert (end_offset <= (PTR_W + 1)'(used));
          if (QUEUE_W'(o + 1) < count)
            assert (i_desc[index+DESC_W'(1)].start == record_end);
            else assert (record_end == i_wp);
          if (i_desc[index].remaining != '0) begin
            if (pending_seen) assert (i_desc[index].remaining == record_words(i_desc[index].count));
            pending_seen = 1'b1;
          end
        end
      end
    end
  end

endmodule
