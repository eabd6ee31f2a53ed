// Every taking-part module gets min(g, E) words, and the pool stays full while demand lasts.
module fv_sched_guarantee
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 2,
    parameter int unsigned N_LANES   = 5
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input out_cfg_t  [N_MODULES-1:0]                  i_out_cfg,
    input th_desc_t  [N_MODULES-1:0][DESCRIPTORS-1:0] i_desc,
    input logic      [N_MODULES-1:0][    QUEUE_W-1:0] i_head,
    input logic      [N_MODULES-1:0][    QUEUE_W-1:0] i_tail,
    input logic      [N_MODULES-1:0]                  i_write_drop,
    input crossing_t                                  i_start_crossing
);

  // CROSSING TIMER
  logic first_r = 1'b1;
  logic [PHASE_W-1:0] phase_r;
  crossing_t crossing_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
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
  // Settings pass the swap check. The queue state is taken at phase 0, when
  // the previous commit and pushes have landed, and held for the crossing.
  // Queued records sit back to back in their region, as the writer leaves them.
  out_cfg_t [N_MODULES-1:0] cfg_r;
  th_desc_t [N_MODULES-1:0][DESCRIPTORS-1:0] desc_r;
  logic [N_MODULES-1:0][QUEUE_W-1:0] head_r;
  logic [N_MODULES-1:0][QUEUE_W-1:0] tail_r;
  out_cfg_t [N_MODULES-1:0] cfg;
  th_desc_t [N_MODULES-1:0][DESCRIPTORS-1:0] desc;
  logic [N_MODULES-1:0][QUEUE_W-1:0] head;
  logic [N_MODULES-1:0][QUEUE_W-1:0] tail;
  logic [5:0] fixed_total;
  logic [5:0] guaranteed_total;
  logic take;
  logic part_sent;

  assign take = first_r || (phase_r == '0);
  assign cfg  = take ? i_out_cfg : cfg_r;
  assign desc = take ? i_desc : desc_r;
  assign head = take ? i_head : head_r;
  assign tail = take ? i_tail : tail_r;

  always_ff @(posedge i_clk) begin
    cfg_r  <= cfg;
    desc_r <= desc;
    head_r <= head;
    tail_r <= tail;
  end

  always_comb begin
    if (first_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    fixed_total = '0;
    guaranteed_total = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      fixed_total = fixed_total + 6'(fixed_words(cfg[m].mode, cfg[m].top_n));
      if (cfg[m].mode == MODE_THRESHOLD) begin
        guaranteed_total = guaranteed_total + 6'(cfg[m].guarantee);
        assume (cfg[m].guarantee >= 2);
        assume (cfg[m].guarantee <= cfg[m].cap);
        assume (cfg[m].quantum >= 1);
      end
      assume ((tail[m] - head[m]) <= QUEUE_W'(DESCRIPTORS));
      // only the oldest record with words left can be part-sent
      part_sent = 1'b0;
      for (int j = 0; j < DESCRIPTORS; j++) begin
        logic [DESC_W-1:0] index;
        logic [DESC_W-1:0] next;
        index = head[m][DESC_W-1:0] + DESC_W'(j);
        next  = index + DESC_W'(1);
        assume (desc[m][index].remaining <= record_words(desc[m][index].count));
        assume (desc[m][index].count <= ENTRY_COUNT_W'(CELLS));
        if (QUEUE_W'(j + 1) < (tail[m] - head[m]))
          assume (desc[m][next].start == desc[m][index].start + PTR_W'(desc[m][index].count));
        if ((QUEUE_W'(j) < (tail[m] - head[m])) && (desc[m][index].remaining != '0)) begin
          if (part_sent) assume (desc[m][index].remaining == record_words(desc[m][index].count));
          part_sent = 1'b1;
        end
      end
    end
    assume (32'(fixed_total + guaranteed_total) + 1 <= N_LANES);
  end

  logic [N_MODULES-1:0][POOL_W-1:0] granted;

  vae_alloc #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_run             (i_rst_n),
      .i_phase           (phase_r),
      .i_crossing        (crossing_r),
      .i_flush           (1'b0),
      .i_out_cfg         (cfg),
      .i_desc            (desc),
      .i_desc_sum        ('0),
      .i_head            (head),
      .i_tail            (tail),
      .i_write_drop      (i_write_drop),
      .o_read_mod        (),
      .o_read_start      (),
      .o_commit          (),
      .o_commit_remaining(),
      .o_granted         (granted),
      .o_truncated       (),
      .o_cut             (),
      .o_words           (),
      .o_record          (),
      .o_record_sum      (),
      .o_source          (),
      .o_trunc           (),
      .o_seu             (),
      .o_seu_global      ()
  );

  // REFERENCE DEMAND
  // Eligible words of each module, saturated above the pool.
  crossing_t building;
  logic [N_MODULES-1:0][8:0] demand;
  logic [N_MODULES-1:0][8:0] demand_r;
  logic [5:0] pool;

  assign building = crossing_r + CROSS_W'(1);
  assign pool = 6'(N_LANES - 1) - fixed_total;

  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      demand[m] = '0;
      for (int i = 0; i < DESCRIPTORS; i++) begin
        logic [DESC_W-1:0] position;
        crossing_t age;
        crossing_t slack;
        position = DESC_W'(i) - head[m][DESC_W-1:0];
        age = building - desc[m][i].crossing;
        slack = desc[m][i].deadline - building;
        if ((QUEUE_W'(position) < (tail[m] - head[m])) && (cfg[m].mode == MODE_THRESHOLD)
            && !age[CROSS_W-1] && (age >= CROSS_W'(3)) && !slack[CROSS_W-1])
          demand[m] = demand[m] + 9'(desc[m][i].remaining);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) demand_r <= '0;
    else if (phase_r == '0) demand_r <= demand;
  end

  // PROPERTY
  logic check;
  logic [5:0] granted_total;
  logic [5:0] wanted_total;

  assign check = !first_r && i_rst_n && (phase_r == PHASE_W'(PH_FILL + 1));

  always_comb begin
    granted_total = '0;
    wanted_total  = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      logic [8:0] guarantee;
      logic [8:0] limit;
      guarantee = (cfg[m].mode == MODE_THRESHOLD) ? 9'(cfg[m].guarantee) : '0;
      limit = (cfg[m].mode == MODE_THRESHOLD) ? 9'(cfg[m].cap) : '0;
      if (demand_r[m] < guarantee) guarantee = demand_r[m];
      if (demand_r[m] < limit) limit = demand_r[m];
      granted_total = granted_total + 6'(granted[m]);
      wanted_total  = wanted_total + 6'(limit);
      if (check) begin
        assert (9'(granted[m]) >= guarantee);
        assert (9'(granted[m]) <= limit);
      end
    end
    if (check) begin
      assert (granted_total <= pool);
      assert ((granted_total == pool) || (granted_total == wanted_total));
    end
  end

  // STATE INVARIANTS
  // The allocator keeps the same facts as concurrent assertions, except the
  // agreement of register copies, which holds only because no upset is
  // injected in the proof.
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (phase_r < PHASE_W'(PHASES));
      assert ((u_dut.o_seu == '0) && !u_dut.o_seu_global);
    end
  end

  // The scan and the reference demand read the same queue at phase 0, and the
  // fill leaves either no rest or every module at its limit. These two close
  // the induction step.
  always_comb begin
    if (!first_r && i_rst_n) begin
      for (int m = 0; m < N_MODULES; m++)
        assert (u_dut.elig_q[m] == ((demand_r[m] > 9'(POOL_MAX)) ? 4'(POOL_MAX + 1) : 4'(demand_r[m])));
      if ((phase_r > PHASE_W'(PH_FILL)) && (phase_r <= PHASE_W'(PH_COMMIT)) && (u_dut.rest_q != '0))
        for (int m = 0; m < N_MODULES; m++) assert (4'(granted[m]) == u_dut.limit_q[m]);
    end
  end

  // REACHABILITY
  always_comb begin
    if (check) begin
      cover ((granted_total == pool) && (pool >= 6'd3) && (granted[0] != '0) && (granted[1] != '0));
      cover ((granted_total == wanted_total) && (granted_total < pool) && (granted[1] != '0));
    end
  end

  fv_alloc_check #(
      .N_MODULES(N_MODULES)
  ) u_check (
      .i_check       (!first_r && i_rst_n),
      .i_phase       (phase_r),
      .i_out_cfg     (cfg),
      .i_desc        (desc),
      .i_elig_q      (u_dut.elig_q),
      .i_cand_index_q(u_dut.cand_index_q),
      .i_cand_valid_q(u_dut.cand_valid_q),
      .i_record_q    (u_dut.record_q),
      .i_limit_q     (u_dut.limit_q),
      .i_limit_d     (u_dut.limit_d),
      .i_granted     (granted),
      .i_ptr_q       (u_dut.ptr_q),
      .i_work_ptr_q  (u_dut.work_ptr_q),
      .i_rest_q      (u_dut.rest_q),
      .i_pool        (u_dut.pool),
      .i_extra_count (u_dut.extra_count)
  );

endmodule
