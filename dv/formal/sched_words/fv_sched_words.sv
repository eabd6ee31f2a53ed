// No threshold word is lost or duplicated: pushed = sent + dropped + queued, and every drop is counted.
module fv_sched_words
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 1,
    parameter int unsigned N_LANES   = 4
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_flush,
    input out_cfg_t  [N_MODULES-1:0] i_out_cfg,
    input tag_t                      i_th_tag,
    input logic      [          4:0] i_th_count,
    input crossing_t                 i_start_crossing
);

  // CROSSING TIMER
  logic first_r = 1'b1;
  logic [PHASE_W-1:0] phase_r;
  crossing_t crossing_r;
  tag_t tag_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    tag_r   <= i_th_tag;
    if (!i_rst_n) begin
      phase_r <= '0;
      crossing_r <= i_start_crossing;
    end else if (phase_r == PHASE_W'(PHASES - 1)) begin
      phase_r <= '0;
      crossing_r <= crossing_r + CROSS_W'(1);
    end else begin
      phase_r <= phase_r + PHASE_W'(1);
    end
  end

  // ENVIRONMENT
  // Settings pass the swap check and change only at phase 0. Beats follow
  // the slot schedule of the crossing after their input crossing, and a
  // flush comes only at a boundary.
  out_cfg_t [N_MODULES-1:0] cfg_r;
  logic [5:0] fixed_total;
  logic [5:0] guaranteed_total;

  always_ff @(posedge i_clk) cfg_r <= i_out_cfg;

  always_comb begin
    if (first_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    if (!first_r && (phase_r != '0)) assume (i_out_cfg == cfg_r);
    if (phase_r != '0) assume (!i_flush);
    fixed_total = '0;
    guaranteed_total = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      fixed_total = fixed_total + 6'(fixed_words(i_out_cfg[m].mode, i_out_cfg[m].top_n));
      if (i_out_cfg[m].mode == MODE_THRESHOLD) begin
        guaranteed_total = guaranteed_total + 6'(i_out_cfg[m].guarantee);
        assume (i_out_cfg[m].guarantee >= 2);
        assume (i_out_cfg[m].guarantee <= i_out_cfg[m].cap);
        assume (i_out_cfg[m].quantum >= 1);
      end
    end
    assume (32'(fixed_total + guaranteed_total) + 1 <= N_LANES);

    assume (i_th_count <= 5'(CELLS_PER_CYCLE));
    assume (32'(i_th_tag.mod) == 32'(phase_r) / SLOT_CYCLES);
    assume (32'(i_th_tag.slot_cycle) == 32'(phase_r) % SLOT_CYCLES);
    assume (i_th_tag.crossing == crossing_r - CROSS_W'(1));
    assume ($signed(i_th_tag.due - i_th_tag.crossing) >= $signed(CROSS_W'(L_MIN)));
    assume ($signed(i_th_tag.due - i_th_tag.crossing) <= $signed(CROSS_W'(L_MAX)));
    if (i_th_tag.slot_cycle != 2'd0) begin
      assume (i_th_tag.valid == tag_r.valid);
      assume (i_th_tag.mode == tag_r.mode);
      assume (i_th_tag.masked == tag_r.masked);
      assume (i_th_tag.due == tag_r.due);
    end
  end

  // DESIGN
  // The fixed-record rings and the formatter are empty stand-ins, so the
  // scheduler holds only the threshold buffer and the allocator.
  logic [N_MODULES-1:0][DESC_W:0] trunc;

  vae_sched #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (i_rst_n),
      .i_phase            (phase_r),
      .i_crossing         (crossing_r),
      .i_flush            (i_flush),
      .i_out_cfg          (i_out_cfg),
      .i_out_latency      ('0),
      .i_enc_tag          ('0),
      .i_enc_werr         ('0),
      .i_latents          ('0),
      .i_topn_tag         ('0),
      .i_topn_words       ('0),
      .i_th_tag           (i_th_tag),
      .i_th_count         (i_th_count),
      .i_th_entries       ('0),
      .i_th_sum           ('0),
      .o_lane_data        (),
      .o_lane_strobe      (),
      .o_trunc            (trunc),
      .o_fixed_discard    (),
      .o_rpt_valid        (),
      .o_rpt_fixed_late   (),
      .o_rpt_fixed_missing(),
      .o_rpt_th_overdue   (),
      .o_seu              (),
      .o_seu_global       ()
  );

  th_desc_t [N_MODULES-1:0][DESCRIPTORS-1:0] desc;
  logic [N_MODULES-1:0][QUEUE_W-1:0] head;
  logic [N_MODULES-1:0][QUEUE_W-1:0] tail;
  logic [N_MODULES-1:0] write_drop;
  logic commit;

  assign desc = u_sched.desc;
  assign head = u_sched.head;
  assign tail = u_sched.tail;
  assign write_drop = u_sched.write_drop;
  assign commit = u_sched.commit;

  // WORD ACCOUNTS
  // The account is the simulation-only one of vae_sched, read with the
  // SYNTHESIS macro left undefined. Only the drop count is kept here.
  for (genvar m = 0; m < N_MODULES; m++) begin : g_account
    logic [4:0] drops;

    always_comb begin
      drops = '0;
      for (int i = 0; i < DESCRIPTORS; i++) begin
        logic [DESC_W-1:0] position;
        position = DESC_W'(i) - head[m][DESC_W-1:0];
        if ((QUEUE_W'(position) < (tail[m] - head[m]))
            && ((commit && u_sched.u_alloc.drop_q[m][i]) || (i_flush && (desc[m][i].remaining != '0))))
          drops = drops + 5'(1);
      end
    end

    // PROPERTY
    always_comb begin
      if (!first_r && i_rst_n) begin
        assert (u_sched.g_check[m].pushed_r
            == u_sched.g_check[m].sent_r + u_sched.g_check[m].dropped_r + u_sched.g_check[m].queued);
        assert (32'(trunc[m]) == 32'(drops) + 32'(write_drop[m]));
      end
    end
  end

  // STATE INVARIANTS
  // The queue shape and the allocator state are checked in the region and
  // guarantee proofs, whose environments include this one. The same facts
  // are concurrent assertions in the RTL, except the agreement of register
  // copies, which holds only because no upset is injected in the proof.
  crossing_t building;

  assign building = crossing_r + CROSS_W'(1);

  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (phase_r < PHASE_W'(PHASES));
      assert ((u_sched.u_tbuf.o_seu == '0) && !u_sched.u_tbuf.o_seu_global);
      assert ((u_sched.u_alloc.o_seu == '0) && !u_sched.u_alloc.o_seu_global);
      if (u_sched.u_tbuf.beat && (i_th_tag.slot_cycle != '0))
        assert (32'(u_sched.u_tbuf.run_q) <= CELLS_PER_CYCLE * 32'(i_th_tag.slot_cycle));
    end
  end

  for (genvar m = 0; m < N_MODULES; m++) begin : g_invariant
    // queue ages
    always_comb begin
      if (!first_r && i_rst_n) begin
        for (int o = 0; o < DESCRIPTORS; o++) begin
          logic [DESC_W-1:0] index;
          crossing_t age;
          crossing_t span;
          index = head[m][DESC_W-1:0] + DESC_W'(o);
          age   = building - desc[m][index].crossing;
          span  = desc[m][index].deadline - desc[m][index].crossing;
          if (QUEUE_W'(o) < (tail[m] - head[m])) begin
            assert ((age >= CROSS_W'(2)) && (age <= CROSS_W'(L_MAX + TRUNC_SLACK + 1)));
            assert ((span >= CROSS_W'(L_MIN + TRUNC_SLACK))
                && (span <= CROSS_W'(L_MAX + TRUNC_SLACK)));
            if (QUEUE_W'(o + 1) < (tail[m] - head[m]))
              assert ((building - desc[m][index+DESC_W'(1)].crossing) <= age);
            if (o == 0) assert ($signed(desc[m][index].deadline - building) >= -1);
          end
        end
      end
    end
  end

endmodule
