// No threshold word is lost or duplicated: pushed = sent + dropped + queued, and every drop is counted.
module fv_sched_words
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 1,
    parameter int unsigned N_LANES   = 4,
    parameter bit          STEP      = 1'b0  // add the facts that the induction step needs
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

  // COMMIT
  // A commit only takes words away, and words leave in queue order. The
  // region proof assumes this of the allocator.
  always_comb begin
    if (!first_r && i_rst_n && commit) begin
      for (int m = 0; m < N_MODULES; m++) begin
        logic pending_seen;
        pending_seen = 1'b0;
        for (int o = 0; o < DESCRIPTORS; o++) begin
          logic [DESC_W-1:0] index;
          index = head[m][DESC_W-1:0] + DESC_W'(o);
          if (QUEUE_W'(o) < (tail[m] - head[m])) begin
            assert (u_sched.commit_remaining[m][index] <= desc[m][index].remaining);
            if (u_sched.commit_remaining[m][index] != '0) begin
              if (pending_seen)
                assert (u_sched.commit_remaining[m][index] == desc[m][index].remaining);
              pending_seen = 1'b1;
            end
          end
        end
      end
    end
  end

  // The copies of every triplicated register agree, because no upset is
  // injected in the proof.
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (phase_r < PHASE_W'(PHASES));
      assert ((u_sched.u_tbuf.o_seu == '0) && !u_sched.u_tbuf.o_seu_global);
      assert ((u_sched.u_alloc.o_seu == '0) && !u_sched.u_alloc.o_seu_global);
    end
  end

  // STATE INVARIANTS
  // The induction step needs the facts below. Between the scan and the
  // commit a queue changes only by a push at its tail, so the scan results
  // keep pointing at queued records.
  if (STEP) begin : g_step
    // QUEUE SHAPE
    // The buffer keeps its queue in the shape that the region proof checks,
    // in an environment that contains this one.
    for (genvar m = 0; m < N_MODULES; m++) begin : g_shape
      fv_queue_check #(
          .ASSUME(1'b1)
      ) u_shape (
          .i_check(!first_r),
          .i_desc (desc[m]),
          .i_head (head[m]),
          .i_tail (tail[m]),
          .i_wp   (u_sched.write_ptr[m]),
          .i_rp   (u_sched.read_ptr[m])
      );
    end

    crossing_t building;
    logic after_scan;
    logic after_fetch;
    logic after_plan;

    assign building = crossing_r + CROSS_W'(1);

    assign after_scan = (phase_r >= PHASE_W'(PH_FETCH)) && (phase_r <= PHASE_W'(PH_COMMIT));
    assign after_fetch = (phase_r >= PHASE_W'(PH_PLAN)) && (phase_r <= PHASE_W'(PH_COMMIT));
    assign after_plan = (phase_r > PHASE_W'(PH_PLAN)) && (phase_r <= PHASE_W'(PH_COMMIT));

    for (genvar m = 0; m < N_MODULES; m++) begin : g_invariant
      logic [QUEUE_W-1:0] count;
      logic [3:0] elig;
      logic [DESCRIPTORS-1:0] in_queue;
      logic [DESCRIPTORS-1:0][DESC_W-1:0] position;
      logic [CANDIDATES-1:0] valid;
      logic [CANDIDATES-1:0][DESC_W-1:0] cand;
      logic taking_part;

      assign count = tail[m] - head[m];
      assign elig = u_sched.u_alloc.elig_q[m];
      assign valid = u_sched.u_alloc.cand_valid_q[m];
      assign cand = u_sched.u_alloc.cand_index_q[m];
      assign taking_part = i_out_cfg[m].mode == MODE_THRESHOLD;

      always_comb begin
        for (int i = 0; i < DESCRIPTORS; i++) begin
          position[i] = DESC_W'(i) - head[m][DESC_W-1:0];
          in_queue[i] = QUEUE_W'(position[i]) < count;
        end
      end

      // Records pushed in this crossing sit at the tail. The others are older
      // than the eligible age, so the scan saw every one of them.
      logic [QUEUE_W-1:0] fresh_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_flush || (phase_r == PHASE_W'(PHASES - 1))) fresh_r <= '0;
        else if (u_sched.push[m]) fresh_r <= fresh_r + QUEUE_W'(1);
      end

      // record ages
      always_comb begin
        if (!first_r && i_rst_n) begin
          assert (fresh_r <= count);
          for (int i = 0; i < DESCRIPTORS; i++) begin
            crossing_t age;
            crossing_t span;
            crossing_t slack;
            logic pending;
            age = building - desc[m][i].crossing;
            span = desc[m][i].deadline - desc[m][i].crossing;
            slack = desc[m][i].deadline - building;
            pending = in_queue[i] && (desc[m][i].remaining != '0);
            if (in_queue[i] && (QUEUE_W'(position[i]) >= count - fresh_r))
              assert (pending && (age == CROSS_W'(2)));
            if (pending) begin
              assert ((span >= CROSS_W'(L_MIN + TRUNC_SLACK)) && (span <= CROSS_W'(L_MAX + TRUNC_SLACK)));
              assert ($signed(slack) >= -1);
              assert ((age >= CROSS_W'(2)) && (age <= CROSS_W'(L_MAX + TRUNC_SLACK + 1)));
              if (QUEUE_W'(position[i]) < count - fresh_r) assert (age >= CROSS_W'(3));
              if (after_scan && !u_sched.u_alloc.drop_q[m][i]) assert (!slack[CROSS_W-1]);
            end
          end
        end
      end

      // scan registers
      // The scan proof checks the scan results against the queue at the scan,
      // and between the scan and the commit the queue changes only at its tail.
      fv_scan_check #(
          .ASSUME(1'b1)
      ) u_scan_given (
          .i_check      (!first_r && i_rst_n && (phase_r == PHASE_W'(PH_SCAN)) && !i_flush),
          .i_taking_part(taking_part),
          .i_building   (building),
          .i_desc       (desc[m]),
          .i_head       (head[m]),
          .i_tail       (tail[m]),
          .i_drop       (u_sched.u_alloc.drop[m]),
          .i_elig       (u_sched.u_alloc.elig_words[m]),
          .i_cand_index (u_sched.u_alloc.cand_index[m]),
          .i_cand_valid (u_sched.u_alloc.cand_valid[m])
      );

      fv_scan_check u_scan_kept (
          .i_check      (!first_r && i_rst_n && after_scan),
          .i_taking_part(taking_part),
          .i_building   (building),
          .i_desc       (desc[m]),
          .i_head       (head[m]),
          .i_tail       (tail[m]),
          .i_drop       (u_sched.u_alloc.drop_q[m]),
          .i_elig       (elig),
          .i_cand_index (cand),
          .i_cand_valid (valid)
      );

      fv_plan_check #(
          .ASSUME(1'b1)
      ) u_plan_given (
          .i_check (!first_r && i_rst_n && (phase_r == PHASE_W'(PH_PLAN))),
          .i_record(u_sched.u_alloc.record_q[m]),
          .i_words (u_sched.u_alloc.words_d[m])
      );

      fv_plan_check u_plan_kept (
          .i_check (!first_r && i_rst_n && after_plan),
          .i_record(u_sched.u_alloc.record_q[m]),
          .i_words (u_sched.u_alloc.words_q[m])
      );

      // COMMIT ACCOUNT
      // Words taken from each fetched record, and the words left after the
      // commit, worked out from the send-list rule.
      logic [CANDIDATES-1:0][RECORD_WORDS_W-1:0] taken;
      logic [15:0] taken_total;
      logic [15:0] kept;  // words of the records queued now that stay after the commit
      logic [15:0] leaving;

      always_comb begin
        logic [6:0] preceding;
        logic [POOL_W-1:0] granted;
        granted = u_sched.u_alloc.o_granted[m];
        preceding = '0;
        taken_total = '0;
        for (int k = 0; k < CANDIDATES; k++) begin
          logic [6:0] rest;
          rest = (7'(granted) > preceding) ? 7'(granted) - preceding : '0;
          taken[k] = (rest < 7'(u_sched.u_alloc.record_q[m][k].remaining)) ? RECORD_WORDS_W'(rest)
              : u_sched.u_alloc.record_q[m][k].remaining;
          preceding = preceding + 7'(u_sched.u_alloc.record_q[m][k].remaining);
          taken_total = taken_total + 16'(taken[k]);
        end
        kept = '0;
        leaving = '0;
        for (int i = 0; i < DESCRIPTORS; i++) begin
          if (in_queue[i]) kept = kept + 16'(u_sched.commit_remaining[m][i]);
          if (in_queue[i])
            leaving = leaving + 16'(desc[m][i].remaining - u_sched.commit_remaining[m][i]);
        end
      end

      always_comb begin
        if (!first_r && i_rst_n && commit) begin
          for (int i = 0; i < DESCRIPTORS; i++) begin
            logic [RECORD_WORDS_W-1:0] expected;
            expected = u_sched.u_alloc.drop_q[m][i] ? '0 : desc[m][i].remaining;
            for (int k = 0; k < CANDIDATES; k++) begin
              if (valid[k] && (cand[k] == DESC_W'(i))) expected = expected - taken[k];
            end
            if (in_queue[i]) assert (u_sched.commit_remaining[m][i] == expected);
            // records ahead of the new head leave with no words
            if (in_queue[i] && (QUEUE_W'(position[i]) < QUEUE_W'(u_sched.u_tbuf.g_mod[m].new_head - head[m])))
              assert (u_sched.commit_remaining[m][i] == '0);
          end
          assert (taken_total == 16'(u_sched.u_alloc.o_granted[m]));
          assert (leaving == u_sched.g_check[m].dropping + taken_total);
          assert (kept == u_sched.g_check[m].queued - leaving);
        end
      end

      always_comb begin
        if (!first_r && i_rst_n && after_fetch) begin
          for (int k = 0; k < CANDIDATES; k++) begin
            if (valid[k])
              assert (u_sched.u_alloc.record_q[m][k] == desc[m][cand[k]]);
              else assert (u_sched.u_alloc.record_q[m][k].remaining == '0);
          end
          assert (u_sched.u_alloc.limit_q[m] == u_sched.u_alloc.limit_d[m]);
          assert (4'(u_sched.u_alloc.o_granted[m]) <= u_sched.u_alloc.limit_q[m]);
        end
      end
    end
  end

endmodule
